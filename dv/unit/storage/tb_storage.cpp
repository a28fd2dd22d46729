// Storage unit testbench, every unit checked against its own C++ model

#include "Vtb_storage_top.h"
#include "Vtb_storage_top___024root.h"
#include "verilated.h"

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace {

Vtb_storage_top* top = nullptr;
int passed = 0;
int failed = 0;

// Result of one named test, keeping the first mismatch for the log
struct Check {
  std::string name;
  long errors = 0;
  long checks = 0;
  std::string first;

  explicit Check(std::string test_name) : name(std::move(test_name)) {}

  bool expect(bool ok, const char* format, ...) {
    checks++;
    if (ok) return true;
    if (errors++ == 0) {
      char text[512];
      va_list args;
      va_start(args, format);
      vsnprintf(text, sizeof text, format, args);
      va_end(args);
      first = text;
    }
    return false;
  }

  void done(bool extra_ok = true, const char* extra = "") {
    if (errors == 0 && extra_ok && checks > 0) {
      passed++;
      printf("PASS %s (%ld checks)\n", name.c_str(), checks);
    } else {
      failed++;
      printf("FAIL %s: %ld of %ld checks failed%s%s%s\n", name.c_str(), errors, checks,
             errors ? ", first: " : "", first.c_str(), extra_ok ? "" : extra);
    }
  }
};

uint64_t mask64(int bits) { return bits >= 64 ? ~0ull : ((1ull << bits) - 1); }

int secded_checks(int width) {
  int hamming = 1;
  while ((1 << hamming) < width + hamming + 1) hamming++;
  return hamming + 1;
}

int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

// Sizes from the unit parameters, worked out again here
struct Size {
  const char* name;
  int node_aw, l_bits[4], pool_bits;
  int list_count, list_w, pool_base, l_base[4];
  int info_w, count_w, entry_w, ptr_code_w, info_code_w, entry_code_w;
  int count_lsb;

  Size(const char* size_name, int node, int l0, int l_upper, int pool)
      : name(size_name), node_aw(node), l_bits{l0, l_upper, l_upper, l_upper}, pool_bits(pool) {
    int base = 0;
    for (int level = 0; level < 4; level++) {
      l_base[level] = base;
      base += 1 << l_bits[level];
    }
    pool_base = base;
    list_count = base + (1 << pool_bits);
    list_w = clog2(list_count);
    int wheel_bits = l_bits[0] + l_bits[1] + l_bits[2] + l_bits[3];
    int key_w = wheel_bits > 16 ? wheel_bits : 16;
    info_w = 2 + list_w + 8 + 2 + key_w + 1;
    count_w = node_aw + 1;
    entry_w = 2 * node_aw + count_w + 1;
    count_lsb = 2 * node_aw;
    ptr_code_w = node_aw + secded_checks(node_aw);
    info_code_w = info_w + secded_checks(info_w);
    entry_code_w = entry_w + secded_checks(entry_w);
  }
};

const Size sizes[2] = {Size("full", 16, 8, 6, 6), Size("small", 4, 2, 2, 3)};

// Reference SECDED encoder: data low, Hamming checks above, overall parity on top
uint64_t ref_encode(uint64_t data, int width) {
  int hamming = secded_checks(width) - 1;
  uint64_t checks = 0;
  int position = 2;
  for (int i = 0; i < width; i++) {
    do position++;
    while ((position & (position - 1)) == 0);
    if ((data >> i) & 1) checks ^= static_cast<uint64_t>(position);
  }
  uint64_t code = (data & mask64(width)) | ((checks & mask64(hamming)) << width);
  return code | (static_cast<uint64_t>(__builtin_parityll(code)) << (width + hamming));
}

void tick() {
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
}

void clear_inputs() {
  for (int z = 0; z < 2; z++) {
    top->ns_rd_en[z] = 0;
    top->ns_next_we[z] = 0;
    top->ns_prev_we[z] = 0;
    top->ns_info_we[z] = 0;
    top->st_rd_en[z] = 0;
    top->st_wr_en[z] = 0;
    top->st_co_we[z] = 0;
    top->st_fns_req[z] = 0;
    top->fn_req[z] = 0;
  }
  top->ram_rd_en = 0;
  top->ram_wr_en = 0;
}

void reset_all() {
  clear_inputs();
  top->rst_n = 0;
  tick();
  tick();
  top->rst_n = 1;
  tick();
}

// ---------------------------------------------------------------- SECDED

struct CodecPort {
  const char* size;
  int width;
  int port;
};

bool codec_single(int port) {
  return port < 6 ? (top->sd_sbe[port / 3] >> (port % 3)) & 1 : (top->sdl_sbe >> (port - 6)) & 1;
}

bool codec_double(int port) {
  return port < 6 ? (top->sd_dbe[port / 3] >> (port % 3)) & 1 : (top->sdl_dbe >> (port - 6)) & 1;
}

void test_secded() {
  std::mt19937_64 rng(101);
  std::vector<CodecPort> codecs;
  for (int z = 0; z < 2; z++) {
    codecs.push_back({sizes[z].name, sizes[z].node_aw, 3 * z});
    codecs.push_back({sizes[z].name, sizes[z].info_w, 3 * z + 1});
    codecs.push_back({sizes[z].name, sizes[z].entry_w, 3 * z + 2});
  }
  Size layout("layout", 10, 8, 6, 6);
  codecs.push_back({layout.name, layout.node_aw, 6});
  codecs.push_back({layout.name, layout.entry_w, 7});

  for (const CodecPort& codec : codecs) {
    int width = codec.width;
    int code_w = width + secded_checks(width);
    int port = codec.port;
    std::vector<uint64_t> values = {0, mask64(width), 0x5555555555555555ull & mask64(width),
                                    0xaaaaaaaaaaaaaaaaull & mask64(width)};
    for (int i = 0; i < width; i++) values.push_back(1ull << i);
    for (int i = 0; i < 16; i++) values.push_back(rng() & mask64(width));

    char label[96];
    snprintf(label, sizeof label, "secded %s width %d", codec.size, width);
    Check encode(std::string(label) + " encode and clean decode");
    Check single(std::string(label) + " every single-bit error");
    Check twice(std::string(label) + " every double-bit error");

    for (size_t v = 0; v < values.size(); v++) {
      uint64_t data = values[v];
      top->sd_data[port] = data;
      top->sd_code_in[port] = ref_encode(data, width);
      top->eval();
      uint64_t code = top->sd_code[port];
      encode.expect(code == ref_encode(data, width), "data %llx code %llx expected %llx",
                    (unsigned long long)data, (unsigned long long)code,
                    (unsigned long long)ref_encode(data, width));
      encode.expect(top->sd_dec[port] == data && !codec_single(port) && !codec_double(port),
                    "clean decode of %llx", (unsigned long long)data);

      for (int a = 0; a < code_w; a++) {
        top->sd_code_in[port] = code ^ (1ull << a);
        top->eval();
        single.expect(top->sd_dec[port] == data && codec_single(port) && !codec_double(port),
                      "data %llx bit %d: got %llx sbe %d dbe %d", (unsigned long long)data, a,
                      (unsigned long long)top->sd_dec[port], codec_single(port),
                      codec_double(port));
      }

      // every bit pair for the patterns and a few random words
      if (v >= 8 && v < values.size() - 4) continue;
      for (int a = 0; a < code_w; a++) {
        for (int b = a + 1; b < code_w; b++) {
          top->sd_code_in[port] = code ^ (1ull << a) ^ (1ull << b);
          top->eval();
          twice.expect(codec_double(port) && !codec_single(port),
                       "data %llx bits %d %d: sbe %d dbe %d", (unsigned long long)data, a, b,
                       codec_single(port), codec_double(port));
        }
      }
    }
    encode.done();
    single.done();
    twice.done();
  }
}

// ---------------------------------------------------------------- RAM

typedef std::array<uint64_t, 3> Word160;

Word160 word_mask(Word160 value, int bits) {
  for (int i = 0; i < 3; i++) {
    int low = i * 64;
    if (bits <= low) value[i] = 0;
    else if (bits < low + 64) value[i] &= mask64(bits - low);
  }
  return value;
}

void test_ram() {
  const int addr_w[6] = {16, 9, 10, 6, 5, 4};
  const int data_w[6] = {22, 56, 15, 80, 150, 8};
  std::mt19937_64 rng(202);

  struct Model {
    std::vector<Word160> mem;
    std::vector<bool> known;
    Word160 out{};
    bool out_known = false;
    long collisions = 0;
    long gap_reads = 0;
  } model[6];
  for (int g = 0; g < 6; g++) {
    model[g].mem.assign(1u << addr_w[g], Word160{});
    model[g].known.assign(1u << addr_w[g], false);
  }
  std::vector<Check> checks;
  for (int g = 0; g < 6; g++) {
    char label[96];
    snprintf(label, sizeof label, "ram %d x %d read-first, write-then-read and hold",
             1 << addr_w[g], data_w[g]);
    checks.emplace_back(label);
  }

  uint16_t hot[6];
  int last_wr_addr = -1;
  for (int cycle = 0; cycle < 60000; cycle++) {
    if (cycle % 2000 == 0) {
      uint16_t base = rng();
      hot[0] = base;
      hot[1] = base ^ 1;
      hot[2] = base ^ 2;
      hot[3] = base ^ 3;
      hot[4] = rng();
      hot[5] = rng();
    }
    bool hold_phase = (cycle / 1000) % 3 == 2;
    bool rd_en = (rng() % 100) < (hold_phase ? 10u : 60u);
    bool wr_en = (rng() % 100) < (hold_phase ? 90u : 60u);
    uint16_t rd_addr = (rng() % 100) < 75 ? hot[rng() % 6] : static_cast<uint16_t>(rng());
    uint16_t wr_addr = (rng() % 100) < 75 ? hot[rng() % 6] : static_cast<uint16_t>(rng());
    if (last_wr_addr >= 0 && rng() % 4 == 0) rd_addr = last_wr_addr;
    if (rng() % 4 == 0) wr_addr = rd_addr;
    Word160 data = {rng(), rng(), rng()};

    top->ram_rd_en = rd_en;
    top->ram_rd_addr = rd_addr;
    top->ram_wr_en = wr_en;
    top->ram_wr_addr = wr_addr;
    for (int i = 0; i < 5; i++) top->ram_wr_data[i] = static_cast<uint32_t>(data[i / 2] >> (32 * (i % 2)));

    for (int g = 0; g < 6; g++) {
      Model& m = model[g];
      uint32_t mask = (1u << addr_w[g]) - 1;
      uint32_t ra = rd_addr & mask;
      uint32_t wa = wr_addr & mask;
      if (rd_en) {
        m.out = m.mem[ra];
        m.out_known = m.known[ra];
        if (wr_en && ra == wa) m.collisions++;
        if (last_wr_addr >= 0 && ra == (static_cast<uint32_t>(last_wr_addr) & mask)) m.gap_reads++;
      }
      if (wr_en) {
        m.mem[wa] = word_mask(data, data_w[g]);
        m.known[wa] = true;
      }
    }
    last_wr_addr = wr_en ? wr_addr : -1;
    tick();

    for (int g = 0; g < 6; g++) {
      Model& m = model[g];
      if (!m.out_known) continue;
      Word160 got{};
      for (int i = 0; i < 5; i++)
        got[i / 2] |= static_cast<uint64_t>(top->ram_rd_data[g][i]) << (32 * (i % 2));
      checks[g].expect(got == m.out, "cycle %d: got %016llx%016llx expected %016llx%016llx", cycle,
                       (unsigned long long)got[1], (unsigned long long)got[0],
                       (unsigned long long)m.out[1], (unsigned long long)m.out[0]);
    }
  }
  clear_inputs();
  for (int g = 0; g < 6; g++)
    checks[g].done(model[g].collisions > 100 && model[g].gap_reads > 100,
                   " (too few same-address collisions)");
}

// ---------------------------------------------------------------- memory access

// Read and write one stored code word of a RAM model, for error injection
struct MemRef {
  std::function<uint64_t(int)> get;
  std::function<void(int, uint64_t)> set;
};

template <class Array>
MemRef mem_ref(Array& array) {
  return MemRef{[&array](int index) { return static_cast<uint64_t>(array[index]); },
                [&array](int index, uint64_t value) { array[index] = value; }};
}

#ifndef STORAGE_NO_INJECTION
enum { MEM_NEXT, MEM_PREV, MEM_INFO, MEM_ENTRY };

MemRef memory(int z, int which) {
  Vtb_storage_top___024root* root = top->rootp;
  if (z == 0) {
    switch (which) {
      case MEM_NEXT:
        return mem_ref(root->tb_storage_top__DOT__g_size__BRA__0__KET____DOT__u_size__DOT__u_node_store__DOT__u_next_ram__DOT__mem);
      case MEM_PREV:
        return mem_ref(root->tb_storage_top__DOT__g_size__BRA__0__KET____DOT__u_size__DOT__u_node_store__DOT__u_prev_ram__DOT__mem);
      case MEM_INFO:
        return mem_ref(root->tb_storage_top__DOT__g_size__BRA__0__KET____DOT__u_size__DOT__u_node_store__DOT__u_info_ram__DOT__mem);
      default:
        return mem_ref(root->tb_storage_top__DOT__g_size__BRA__0__KET____DOT__u_size__DOT__u_slot_table__DOT__u_ram__DOT__mem);
    }
  }
  switch (which) {
    case MEM_NEXT:
      return mem_ref(root->tb_storage_top__DOT__g_size__BRA__1__KET____DOT__u_size__DOT__u_node_store__DOT__u_next_ram__DOT__mem);
    case MEM_PREV:
      return mem_ref(root->tb_storage_top__DOT__g_size__BRA__1__KET____DOT__u_size__DOT__u_node_store__DOT__u_prev_ram__DOT__mem);
    case MEM_INFO:
      return mem_ref(root->tb_storage_top__DOT__g_size__BRA__1__KET____DOT__u_size__DOT__u_node_store__DOT__u_info_ram__DOT__mem);
    default:
      return mem_ref(root->tb_storage_top__DOT__g_size__BRA__1__KET____DOT__u_size__DOT__u_slot_table__DOT__u_ram__DOT__mem);
  }
}
#endif

// ---------------------------------------------------------------- node store

struct NodeModel {
  std::vector<uint64_t> word[3];
  std::vector<bool> known[3];
  uint64_t out[3] = {0, 0, 0};
  bool out_known = false;
};

void node_write(int z, int node, uint64_t next, uint64_t prev, uint64_t info) {
  top->ns_next_we[z] = 1;
  top->ns_next_addr[z] = node;
  top->ns_next_data[z] = next;
  top->ns_prev_we[z] = 1;
  top->ns_prev_addr[z] = node;
  top->ns_prev_data[z] = prev;
  top->ns_info_we[z] = 1;
  top->ns_info_addr[z] = node;
  top->ns_info_data[z] = info;
}

void test_node_store() {
  std::mt19937_64 rng(303);
  NodeModel model[2];
  Check traffic[2] = {Check("node store full random traffic, read-first and hold"),
                      Check("node store small random traffic, read-first and hold")};
  long collisions[2] = {0, 0};
  for (int z = 0; z < 2; z++) {
    int count = 1 << sizes[z].node_aw;
    for (int a = 0; a < 3; a++) {
      model[z].word[a].assign(count, 0);
      model[z].known[a].assign(count, false);
    }
  }

  uint16_t hot[2][4];
  for (int cycle = 0; cycle < 40000; cycle++) {
    for (int z = 0; z < 2; z++) {
      const Size& size = sizes[z];
      NodeModel& m = model[z];
      uint32_t node_mask = mask64(size.node_aw);
      if (cycle % 1000 == 0)
        for (int i = 0; i < 4; i++) hot[z][i] = rng() & node_mask;
      auto pick = [&]() -> uint16_t {
        return (rng() % 100) < 60 ? hot[z][rng() % 4] : static_cast<uint16_t>(rng() & node_mask);
      };
      bool hold_phase = (cycle / 500) % 4 == 3;
      bool rd_en = (rng() % 100) < (hold_phase ? 10u : 60u);
      uint16_t rd_node = pick();
      bool we[3];
      uint16_t addr[3];
      uint64_t data[3];
      const int widths[3] = {size.node_aw, size.node_aw, size.info_w};
      for (int a = 0; a < 3; a++) {
        we[a] = (rng() % 100) < 50;
        addr[a] = (rng() % 4 == 0) ? rd_node : pick();
        data[a] = rng() & mask64(widths[a]);
      }
      top->ns_rd_en[z] = rd_en;
      top->ns_rd_node[z] = rd_node;
      top->ns_next_we[z] = we[0];
      top->ns_next_addr[z] = addr[0];
      top->ns_next_data[z] = data[0];
      top->ns_prev_we[z] = we[1];
      top->ns_prev_addr[z] = addr[1];
      top->ns_prev_data[z] = data[1];
      top->ns_info_we[z] = we[2];
      top->ns_info_addr[z] = addr[2];
      top->ns_info_data[z] = data[2];

      if (rd_en) {
        m.out_known = true;
        for (int a = 0; a < 3; a++) {
          m.out[a] = m.word[a][rd_node];
          m.out_known = m.out_known && m.known[a][rd_node];
          if (we[a] && addr[a] == rd_node) collisions[z]++;
        }
      }
      for (int a = 0; a < 3; a++) {
        if (!we[a]) continue;
        m.word[a][addr[a]] = data[a];
        m.known[a][addr[a]] = true;
      }
    }
    tick();
    for (int z = 0; z < 2; z++) {
      const Size& size = sizes[z];
      NodeModel& m = model[z];
      if (!m.out_known) continue;
      uint64_t code[3] = {top->ns_next_code[z], top->ns_prev_code[z], top->ns_info_code[z]};
      uint64_t expected[3] = {ref_encode(m.out[0], size.node_aw),
                              ref_encode(m.out[1], size.node_aw),
                              ref_encode(m.out[2], size.info_w)};
      traffic[z].expect(code[0] == expected[0] && code[1] == expected[1] && code[2] == expected[2],
                        "cycle %d: codes %llx %llx %llx, expected %llx %llx %llx", cycle,
                        (unsigned long long)code[0], (unsigned long long)code[1],
                        (unsigned long long)code[2], (unsigned long long)expected[0],
                        (unsigned long long)expected[1], (unsigned long long)expected[2]);
      traffic[z].expect(top->ns_decoded_next[z] == m.out[0] &&
                            top->ns_decoded_prev[z] == m.out[1] &&
                            top->ns_decoded_info[z] == m.out[2],
                        "cycle %d: next %x prev %x info %llx, expected %llx %llx %llx", cycle,
                        top->ns_decoded_next[z], top->ns_decoded_prev[z],
                        (unsigned long long)top->ns_decoded_info[z], (unsigned long long)m.out[0],
                        (unsigned long long)m.out[1], (unsigned long long)m.out[2]);
      traffic[z].expect(top->ns_decoded_sbe[z] == 0 && top->ns_decoded_dbe[z] == 0,
                        "cycle %d: flags %x %x", cycle, top->ns_decoded_sbe[z],
                        top->ns_decoded_dbe[z]);
    }
  }
  clear_inputs();
  for (int z = 0; z < 2; z++) traffic[z].done(collisions[z] > 100, " (too few collisions)");

#ifndef STORAGE_NO_INJECTION
  // Flip stored bits of one node, one array at a time, and read it back.
  const char* array_name[3] = {"next", "prev", "info"};
  for (int z = 0; z < 2; z++) {
    const Size& size = sizes[z];
    const int widths[3] = {size.node_aw, size.node_aw, size.info_w};
    for (int a = 0; a < 3; a++) {
      char label[96];
      snprintf(label, sizeof label, "node store %s injected errors in %s", size.name,
               array_name[a]);
      Check single(std::string(label) + ", every single bit");
      Check twice(std::string(label) + ", every bit pair");
      int code_w = widths[a] + secded_checks(widths[a]);
      MemRef stored = memory(z, a);
      for (int round = 0; round < 2; round++) {
        int node = rng() & mask64(size.node_aw);
        uint64_t value[3] = {rng() & mask64(size.node_aw), rng() & mask64(size.node_aw),
                             rng() & mask64(size.info_w)};
        // The RAM checker expects a read right after a write to return it, so
        // we leave an idle cycle before damaging the word.
        node_write(z, node, value[0], value[1], value[2]);
        tick();
        clear_inputs();
        tick();
        uint64_t clean = stored.get(node);
        for (int first = 0; first < code_w; first++) {
          for (int second = first; second < code_w; second++) {
            uint64_t flips = (1ull << first) | (1ull << second);
            stored.set(node, clean ^ flips);
            top->ns_rd_en[z] = 1;
            top->ns_rd_node[z] = node;
            tick();
            top->ns_rd_en[z] = 0;
            uint64_t got[3] = {top->ns_decoded_next[z], top->ns_decoded_prev[z],
                               top->ns_decoded_info[z]};
            uint64_t code[3] = {top->ns_next_code[z], top->ns_prev_code[z],
                                top->ns_info_code[z]};
            int sbe = top->ns_decoded_sbe[z];
            int dbe = top->ns_decoded_dbe[z];
            bool others = true;
            for (int o = 0; o < 3; o++)
              if (o != a)
                others = others && got[o] == value[o] && code[o] == ref_encode(value[o], widths[o]);
            if (first == second) {
              single.expect(got[a] == value[a] && sbe == (1 << a) && dbe == 0 && others &&
                                code[a] == (clean ^ flips),
                            "node %d bit %d: got %llx sbe %x dbe %x code %llx", node, first,
                            (unsigned long long)got[a], sbe, dbe, (unsigned long long)code[a]);
            } else {
              twice.expect(sbe == 0 && dbe == (1 << a) && others && code[a] == (clean ^ flips),
                           "node %d bits %d %d: sbe %x dbe %x code %llx", node, first, second, sbe,
                           dbe, (unsigned long long)code[a]);
            }
          }
        }
        stored.set(node, clean);
      }
      single.done();
      twice.done();
    }
  }
#endif
}

// ---------------------------------------------------------------- find-next-set model

struct FnsResult {
  bool valid = false;
  bool found = false;
  int index = 0;
};

FnsResult ref_search(const Size& size, int level, int start, const std::vector<bool>& map) {
  FnsResult result;
  result.valid = true;
  int slots = 1 << size.l_bits[level];
  for (int i = start & (slots - 1); i < slots; i++) {
    if (map[i]) {
      result.found = true;
      result.index = i;
      break;
    }
  }
  return result;
}

// ---------------------------------------------------------------- slot table

enum { KIND_NORMAL = 0, KIND_CHECKOUT = 1, KIND_CHECKIN = 2 };

struct SlotModel {
  const Size* size = nullptr;
  std::vector<uint64_t> entry;
  std::vector<bool> known;
  bool co_valid[2] = {false, false};
  int co_list[2] = {0, 0};
  uint64_t co_entry[2] = {0, 0};
  std::vector<bool> wheel;
  uint64_t ram_out = 0;
  bool ram_out_known = false;
  bool from_reg = false;
  uint64_t reg_entry = 0;
  FnsResult fns[2];

  void init(const Size& s) {
    size = &s;
    entry.assign(1 << s.list_w, 0);
    known.assign(1 << s.list_w, false);
    wheel.assign(s.pool_base, false);
  }

  void reset() {
    for (int r = 0; r < 2; r++) {
      co_valid[r] = false;
      co_list[r] = 0;
      co_entry[r] = 0;
    }
    wheel.assign(size->pool_base, false);
    from_reg = false;
    reg_entry = 0;
    fns[0] = fns[1] = FnsResult();
  }

  int held(int list) const {
    for (int r = 0; r < 2; r++)
      if (co_valid[r] && co_list[r] == list) return r;
    return -1;
  }

  std::vector<bool> level_map(int level) const {
    int slots = 1 << size->l_bits[level];
    return std::vector<bool>(wheel.begin() + size->l_base[level],
                             wheel.begin() + size->l_base[level] + slots);
  }

  // One clock edge with the given inputs. In reset the registers stay clear
  // and only the RAM, which has no reset, takes the request.
  void edge(bool in_reset, bool rd_en, int rd_list, bool wr_en, int wr_list, uint64_t wr_entry,
            int kind, int reg, bool co_we, int co_reg, uint64_t co_write, bool fns_req, int level,
            int start) {
    if (in_reset) reset();
    bool co_target_valid = co_valid[co_reg];
    int co_target_list = co_list[co_reg];
    FnsResult request;
    if (fns_req && !in_reset) request = ref_search(*size, level, start, level_map(level));
    if (rd_en) {
      ram_out = entry[rd_list];
      ram_out_known = known[rd_list];
      if (!in_reset) {
        int r = held(rd_list);
        from_reg = r >= 0;
        if (from_reg) reg_entry = co_entry[r];
      }
    }
    if (wr_en) {
      int r = held(wr_list);
      bool map_update = false;
      if (kind == KIND_NORMAL) {
        if (r >= 0) {
          co_entry[r] = wr_entry;
        } else {
          entry[wr_list] = wr_entry;
          known[wr_list] = true;
        }
        map_update = true;
      } else if (kind == KIND_CHECKOUT) {
        if (!in_reset) {
          co_valid[reg] = true;
          co_list[reg] = wr_list;
          co_entry[reg] = wr_entry;
        }
        map_update = true;
      } else if (kind == KIND_CHECKIN) {
        entry[wr_list] = wr_entry;
        known[wr_list] = true;
        if (!in_reset) co_valid[reg] = false;
        map_update = true;
      }
      if (map_update && !in_reset && wr_list < size->pool_base)
        wheel[wr_list] = ((wr_entry >> size->count_lsb) & mask64(size->count_w)) != 0;
    }
    if (co_we && !in_reset) {
      co_entry[co_reg] = co_write;
      if (co_target_valid && co_target_list < size->pool_base)
        wheel[co_target_list] = ((co_write >> size->count_lsb) & mask64(size->count_w)) != 0;
    }
    if (!in_reset) {
      fns[1] = fns[0];
      fns[0] = request;
    }
  }

  bool output_known() const { return from_reg || ram_out_known; }
  uint64_t output() const { return from_reg ? reg_entry : ram_out; }
};

struct SlotInputs {
  bool rd_en = false;
  int rd_list = 0;
  bool wr_en = false;
  int wr_list = 0;
  uint64_t wr_entry = 0;
  int kind = 0;
  int reg = 0;
  bool co_we = false;
  int co_reg = 0;
  uint64_t co_entry = 0;
  bool fns_req = false;
  int level = 0;
  int start = 0;
};

void apply_slot(int z, const SlotInputs& in) {
  top->st_rd_en[z] = in.rd_en;
  top->st_rd_list[z] = in.rd_list;
  top->st_wr_en[z] = in.wr_en;
  top->st_wr_list[z] = in.wr_list;
  top->st_wr_entry[z] = in.wr_entry;
  top->st_wr_kind[z] = in.kind;
  top->st_wr_reg[z] = in.reg;
  top->st_co_we[z] = in.co_we;
  top->st_co_reg[z] = in.co_reg;
  top->st_co_wentry[z] = in.co_entry;
  top->st_fns_req[z] = in.fns_req;
  top->st_fns_level[z] = in.level;
  top->st_fns_start[z] = in.start;
}

struct SlotChecks {
  Check entry;
  Check registers;
  Check fns;

  explicit SlotChecks(const std::string& name)
      : entry("slot table " + name + " entries: RAM, checkout registers and read-during-write"),
        registers("slot table " + name + " checkout register valid, list and entry outputs"),
        fns("slot table " + name + " bitmaps and find-next-set under traffic") {}
};

void compare_slot(int z, const SlotModel& m, SlotChecks& checks, long cycle) {
  if (m.output_known()) {
    checks.entry.expect(top->st_entry[z] == m.output() && !top->st_sbe[z] && !top->st_dbe[z],
                        "cycle %ld: entry %llx sbe %d dbe %d, expected %llx", cycle,
                        (unsigned long long)top->st_entry[z], top->st_sbe[z], top->st_dbe[z],
                        (unsigned long long)m.output());
  }
  int valid = (m.co_valid[0] ? 1 : 0) | (m.co_valid[1] ? 2 : 0);
  bool lists_ok = true;
  for (int r = 0; r < 2; r++)
    if (m.co_valid[r]) lists_ok = lists_ok && ((top->st_co_list[z] >> (16 * r)) & 0xffff) == static_cast<uint32_t>(m.co_list[r]);
  uint64_t entries[2] = {top->st_co_entry0[z], top->st_co_entry1[z]};
  for (int r = 0; r < 2; r++)
    if (m.co_valid[r]) lists_ok = lists_ok && entries[r] == m.co_entry[r];
  checks.registers.expect(top->st_co_valid[z] == valid && lists_ok,
                          "cycle %ld: valid %x lists %08x, expected %x %d %d", cycle,
                          top->st_co_valid[z], top->st_co_list[z], valid, m.co_list[0],
                          m.co_list[1]);
  const FnsResult& due = m.fns[1];
  checks.fns.expect(top->st_fns_valid[z] == due.valid, "cycle %ld: fns valid %d expected %d",
                    cycle, top->st_fns_valid[z], due.valid);
  if (due.valid)
    checks.fns.expect(top->st_fns_found[z] == due.found &&
                          (!due.found || top->st_fns_index[z] == due.index),
                      "cycle %ld: found %d index %d, expected %d %d", cycle, top->st_fns_found[z],
                      top->st_fns_index[z], due.found, due.index);
}

uint64_t random_entry(std::mt19937_64& rng, const Size& size, int zero_percent) {
  uint64_t head = rng() & mask64(size.node_aw);
  uint64_t tail = rng() & mask64(size.node_aw);
  uint64_t count = (static_cast<int>(rng() % 100) < zero_percent) ? 0 : (rng() & mask64(size.count_w));
  if (count == 0 && zero_percent == 0) count = 1;
  return head | (tail << size.node_aw) | (count << size.count_lsb);
}

// Drive both sizes for one edge and check the results
void slot_cycle(SlotModel* model, SlotInputs* in, SlotChecks** checks, long cycle, bool in_reset) {
  top->rst_n = in_reset ? 0 : 1;
  for (int z = 0; z < 2; z++) apply_slot(z, in[z]);
  for (int z = 0; z < 2; z++)
    model[z].edge(in_reset, in[z].rd_en, in[z].rd_list, in[z].wr_en, in[z].wr_list,
                  in[z].wr_entry, in[z].kind, in[z].reg, in[z].co_we, in[z].co_reg,
                  in[z].co_entry, in[z].fns_req, in[z].level, in[z].start);
  tick();
  for (int z = 0; z < 2; z++) compare_slot(z, model[z], *checks[z], cycle);
}

void fns_sweep(SlotModel* model, SlotChecks** checks, long& cycle) {
  for (int level = 0; level < 4; level++) {
    for (int start = 0; start < 256 + 2; start++) {
      SlotInputs in[2];
      for (int z = 0; z < 2; z++) {
        in[z].fns_req = start < 256 && start < (1 << sizes[z].l_bits[0]);
        in[z].level = level;
        in[z].start = start & 0xff;
      }
      slot_cycle(model, in, checks, cycle++, false);
    }
  }
}

long slot_errors(const SlotChecks& checks) {
  return checks.entry.errors + checks.registers.errors + checks.fns.errors;
}

void test_slot_table() {
  std::mt19937_64 rng(404);
  SlotModel model[2];
  SlotChecks full_checks("full");
  SlotChecks small_checks("small");
  SlotChecks* checks[2] = {&full_checks, &small_checks};
  long cycle = 0;
  long held_reads = 0;
  long collisions[2] = {0, 0};
  long co_reads[2] = {0, 0};
  long found[2] = {0, 0};
  long missed[2] = {0, 0};

  reset_all();
  for (int z = 0; z < 2; z++) model[z].init(sizes[z]);

  // initialization pass, every list empty
  for (int list = 0; list < sizes[0].list_count; list++) {
    SlotInputs in[2];
    for (int z = 0; z < 2; z++) {
      if (list >= sizes[z].list_count) continue;
      in[z].wr_en = true;
      in[z].wr_list = list;
      in[z].kind = KIND_NORMAL;
      in[z].wr_entry = 0;
    }
    slot_cycle(model, in, checks, cycle++, false);
  }

  // random traffic in density phases, with resets
  const int zero_percent[5] = {10, 50, 90, 98, 0};
  Check reset_check("slot table reset under traffic clears registers, bitmaps and results");
  long errors_before_reset = 0;
  for (int step = 0; step < 60000; step++) {
    bool in_reset = step > 0 && (step % 7919 == 7918 || step % 7919 == 0);
    if (step > 0 && step % 7919 == 7918)
      errors_before_reset = slot_errors(full_checks) + slot_errors(small_checks);
    if (step > 0 && step % 7919 == 1) {
      for (int z = 0; z < 2; z++)
        reset_check.expect(top->st_co_valid[z] == 0 && !top->st_fns_valid[z],
                           "step %d: registers %x fns valid %d after reset", step,
                           top->st_co_valid[z], top->st_fns_valid[z]);
    }
    if (step > 0 && step % 7919 == 40)
      reset_check.expect(slot_errors(full_checks) + slot_errors(small_checks) == errors_before_reset,
                         "step %d: mismatches in the cycles around a reset", step);
    int density = zero_percent[(step / 3000) % 5];
    SlotInputs in[2];
    for (int z = 0; z < 2; z++) {
      const Size& size = sizes[z];
      SlotModel& m = model[z];
      int hot[8];
      for (int i = 0; i < 8; i++) hot[i] = (i * 7 + (step / 1500) * 13) % size.list_count;
      auto pick = [&]() {
        return (rng() % 2) ? hot[rng() % 8] : static_cast<int>(rng() % size.list_count);
      };
      SlotInputs& x = in[z];
      x.wr_en = rng() % 100 < 70;
      x.wr_list = pick();
      x.kind = KIND_NORMAL;
      x.reg = rng() % 2;
      x.wr_entry = random_entry(rng, size, density);
      int choice = rng() % 100;
      int free_reg = !m.co_valid[0] ? 0 : (!m.co_valid[1] ? 1 : -1);
      int used_reg = m.co_valid[0] ? 0 : (m.co_valid[1] ? 1 : -1);
      if (rng() % 2 && used_reg >= 0 && m.co_valid[1 - used_reg]) used_reg = 1 - used_reg;
      if (choice < 8 && free_reg >= 0) {
        int list = pick();
        while (m.held(list) >= 0) list = rng() % size.list_count;
        x.kind = KIND_CHECKOUT;
        x.reg = free_reg;
        x.wr_list = list;
      } else if (choice < 16 && used_reg >= 0) {
        x.kind = KIND_CHECKIN;
        x.reg = used_reg;
        x.wr_list = m.co_list[used_reg];
      } else if (choice < 40 && used_reg >= 0) {
        x.wr_list = m.co_list[used_reg];
      }
      x.rd_en = rng() % 100 < 70;
      int read_choice = rng() % 100;
      if (read_choice < 30 && used_reg >= 0) x.rd_list = m.co_list[rng() % 2 ? used_reg : 1 - used_reg];
      else if (read_choice < 60) x.rd_list = x.wr_list;
      else x.rd_list = pick();
      if (x.rd_list >= size.list_count) x.rd_list = pick();
      // register port write, never to a register that the entry port uses
      if (used_reg >= 0 && rng() % 100 < 30) {
        x.co_we = true;
        x.co_reg = rng() % 2 && m.co_valid[1 - used_reg] ? 1 - used_reg : used_reg;
        x.co_entry = random_entry(rng, size, density);
        bool conflict = x.wr_en && ((x.kind == KIND_NORMAL && m.held(x.wr_list) == x.co_reg) ||
                                    (x.kind != KIND_NORMAL && x.reg == x.co_reg));
        if (conflict) x.co_we = false;
        if (x.co_we && x.rd_en && m.held(x.rd_list) == x.co_reg) co_reads[z]++;
      }
      x.fns_req = rng() % 100 < 60;
      x.level = rng() % 4;
      x.start = rng() & mask64(size.l_bits[0]);
      if (in_reset) {
        x.kind = x.kind == KIND_CHECKOUT ? KIND_NORMAL : x.kind;
      }
      if (x.rd_en && m.held(x.rd_list) >= 0) held_reads++;
      if (x.rd_en && x.wr_en && x.rd_list == x.wr_list) collisions[z]++;
      if (m.fns[1].valid) (m.fns[1].found ? found[z] : missed[z])++;
    }
    slot_cycle(model, in, checks, cycle++, in_reset);
  }

  for (int z = 0; z < 2; z++) {
    checks[z]->entry.done(collisions[z] > 1000, " (too few read-write collisions)");
    checks[z]->registers.done(co_reads[z] > 500, " (too few reads meeting a register write)");
    checks[z]->fns.done(found[z] > 1000 && missed[z] > 100, " (bitmaps too uniform)");
  }
  reset_check.done(reset_check.checks >= 10 && held_reads > 1000,
                   " (too few resets or held reads)");

  // directed sweeps over three bitmaps: after traffic, empty, top slots only
  SlotChecks full_sweep("full sweep");
  SlotChecks small_sweep("small sweep");
  SlotChecks* sweep[2] = {&full_sweep, &small_sweep};
  fns_sweep(model, sweep, cycle);
  for (int pattern = 0; pattern < 2; pattern++) {
    for (int list = 0; list < sizes[0].pool_base; list++) {
      SlotInputs in[2];
      for (int z = 0; z < 2; z++) {
        const Size& size = sizes[z];
        if (list >= size.pool_base) continue;
        bool top_slot = false;
        for (int level = 0; level < 4; level++)
          top_slot = top_slot || list == size.l_base[level] + (1 << size.l_bits[level]) - 1;
        in[z].wr_en = true;
        in[z].wr_list = list;
        in[z].kind = KIND_NORMAL;
        in[z].wr_entry = random_entry(rng, size, 100);
        if (pattern == 1 && top_slot) in[z].wr_entry = random_entry(rng, size, 0);
        int r = model[z].held(list);
        if (r >= 0) {
          in[z].kind = KIND_CHECKIN;
          in[z].reg = r;
        }
      }
      slot_cycle(model, in, sweep, cycle++, false);
    }
    fns_sweep(model, sweep, cycle);
  }
  for (int z = 0; z < 2; z++) {
    Check result(std::string("slot table ") + sizes[z].name +
                 " find-next-set sweep of every level and start on three bitmaps");
    result.checks = sweep[z]->fns.checks;
    result.errors = slot_errors(*sweep[z]);
    result.first = sweep[z]->fns.first + sweep[z]->entry.first + sweep[z]->registers.first;
    result.done();
  }

#ifndef STORAGE_NO_INJECTION
  for (int z = 0; z < 2; z++) {
    const Size& size = sizes[z];
    Check single(std::string("slot table ") + size.name + " injected errors, every single bit");
    Check twice(std::string("slot table ") + size.name + " injected errors, every bit pair");
    Check held(std::string("slot table ") + size.name + " held list ignores RAM errors");
    MemRef stored = memory(z, MEM_ENTRY);
    SlotModel& m = model[z];
    for (int round = 0; round < 2; round++) {
      int list = rng() % size.list_count;
      while (m.held(list) >= 0) list = rng() % size.list_count;
      uint64_t value = random_entry(rng, size, 50);
      SlotInputs in[2];
      in[z].wr_en = true;
      in[z].wr_list = list;
      in[z].wr_entry = value;
      slot_cycle(model, in, checks, cycle++, false);
      SlotInputs idle[2];
      slot_cycle(model, idle, checks, cycle++, false);
      uint64_t clean = stored.get(list);
      for (int first = 0; first < size.entry_code_w; first++) {
        for (int second = first; second < size.entry_code_w; second++) {
          stored.set(list, clean ^ ((1ull << first) | (1ull << second)));
          top->st_rd_en[z] = 1;
          top->st_rd_list[z] = list;
          top->st_wr_en[z] = 0;
          top->st_fns_req[z] = 0;
          tick();
          top->st_rd_en[z] = 0;
          if (first == second)
            single.expect(top->st_entry[z] == value && top->st_sbe[z] && !top->st_dbe[z],
                          "list %d bit %d: entry %llx sbe %d dbe %d", list, first,
                          (unsigned long long)top->st_entry[z], top->st_sbe[z], top->st_dbe[z]);
          else
            twice.expect(!top->st_sbe[z] && top->st_dbe[z], "list %d bits %d %d: sbe %d dbe %d",
                         list, first, second, top->st_sbe[z], top->st_dbe[z]);
        }
      }

      // restore the word and bring the model's last read back in step
      stored.set(list, clean);
      SlotInputs again[2];
      again[z].rd_en = true;
      again[z].rd_list = list;
      slot_cycle(model, again, checks, cycle++, false);

      // check the list out, damage its RAM copy and read the register instead
      int reg = !m.co_valid[0] ? 0 : (!m.co_valid[1] ? 1 : -1);
      if (reg < 0) {
        reg = 0;
        SlotInputs back[2];
        back[z].wr_en = true;
        back[z].wr_list = m.co_list[0];
        back[z].kind = KIND_CHECKIN;
        back[z].reg = 0;
        slot_cycle(model, back, checks, cycle++, false);
      }
      uint64_t held_value = random_entry(rng, size, 0);
      SlotInputs out[2];
      out[z].wr_en = true;
      out[z].wr_list = list;
      out[z].wr_entry = held_value;
      out[z].kind = KIND_CHECKOUT;
      out[z].reg = reg;
      slot_cycle(model, out, checks, cycle++, false);
      slot_cycle(model, idle, checks, cycle++, false);
      stored.set(list, clean ^ 3);
      SlotInputs read[2];
      read[z].rd_en = true;
      read[z].rd_list = list;
      slot_cycle(model, read, checks, cycle++, false);
      held.expect(top->st_entry[z] == held_value && !top->st_sbe[z] && !top->st_dbe[z],
                  "list %d: entry %llx sbe %d dbe %d", list, (unsigned long long)top->st_entry[z],
                  top->st_sbe[z], top->st_dbe[z]);
      SlotInputs in_back[2];
      in_back[z].wr_en = true;
      in_back[z].wr_list = list;
      in_back[z].wr_entry = value;
      in_back[z].kind = KIND_CHECKIN;
      in_back[z].reg = reg;
      slot_cycle(model, in_back, checks, cycle++, false);
    }
    single.done();
    twice.done();
    held.done();
  }
#endif
  clear_inputs();
}

// ---------------------------------------------------------------- standalone find-next-set

void test_fns() {
  std::mt19937_64 rng(505);
  Check checks[2] = {Check("find-next-set full, random bitmaps and starts, one request per cycle"),
                     Check("find-next-set small, random bitmaps and starts, one request per cycle")};
  FnsResult pipe[2][2];
  long found[2] = {0, 0};
  long missed[2] = {0, 0};
  const int density[6] = {0, 1, 10, 300, 700, 1000};

  reset_all();
  for (int cycle = 0; cycle < 60000; cycle++) {
    bool in_reset = cycle % 9973 == 9972;
    top->rst_n = in_reset ? 0 : 1;
    int per_mille = density[(cycle / 500) % 6];
    for (int z = 0; z < 2; z++) {
      const Size& size = sizes[z];
      std::vector<bool> maps[4];
      for (int level = 0; level < 4; level++) {
        int slots = 1 << size.l_bits[level];
        maps[level].assign(slots, false);
        int level_density = per_mille;
        if (rng() % 8 == 0) level_density = rng() % 2 ? 0 : 1000;
        for (int i = 0; i < slots; i++)
          maps[level][i] = static_cast<int>(rng() % 1000) < level_density;
        if (level_density == 1 && rng() % 2) maps[level][rng() % slots] = true;
      }
      for (int w = 0; w < 8; w++) {
        uint32_t word = 0;
        for (int b = 0; b < 32; b++)
          if (w * 32 + b < static_cast<int>(maps[0].size()) && maps[0][w * 32 + b]) word |= 1u << b;
        top->fn_map0[z][w] = word;
      }
      uint64_t upper[3] = {0, 0, 0};
      for (int level = 1; level < 4; level++)
        for (size_t i = 0; i < maps[level].size(); i++)
          if (maps[level][i]) upper[level - 1] |= 1ull << i;
      top->fn_map1[z] = upper[0];
      top->fn_map2[z] = upper[1];
      top->fn_map3[z] = upper[2];
      bool req = rng() % 100 < 80;
      int level = rng() % 4;
      int start = rng() & 0xff;
      top->fn_req[z] = req;
      top->fn_level[z] = level;
      top->fn_start[z] = start;
      FnsResult request;
      if (req && !in_reset)
        request = ref_search(size, level, start & mask64(size.l_bits[0]), maps[level]);
      if (in_reset) {
        pipe[z][0] = pipe[z][1] = FnsResult();
      } else {
        pipe[z][1] = pipe[z][0];
        pipe[z][0] = request;
      }
    }
    tick();
    for (int z = 0; z < 2; z++) {
      const FnsResult& due = pipe[z][1];
      checks[z].expect(top->fn_valid[z] == due.valid, "cycle %d: valid %d expected %d", cycle,
                       top->fn_valid[z], due.valid);
      if (!due.valid) continue;
      (due.found ? found[z] : missed[z])++;
      checks[z].expect(top->fn_found[z] == due.found && (!due.found || top->fn_index[z] == due.index),
                       "cycle %d: found %d index %d, expected %d %d", cycle, top->fn_found[z],
                       top->fn_index[z], due.found, due.index);
    }
  }
  top->rst_n = 1;
  clear_inputs();
  for (int z = 0; z < 2; z++) checks[z].done(found[z] > 1000 && missed[z] > 1000, " (results too uniform)");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  Verilated::randSeed(7);
  Verilated::threadContextp()->errorLimit(1000000);
  top = new Vtb_storage_top;
  top->clk = 0;
  top->rst_n = 0;
  clear_inputs();
  top->eval();
  reset_all();

  test_secded();
  test_ram();
  test_node_store();
  test_slot_table();
  test_fns();

  // Assertion failures are counted rather than fatal, so the run finishes.
  top->final();
  Check assertions("bound storage assertions");
  int assertion_failures = Verilated::threadContextp()->errorCount();
  assertions.expect(assertion_failures == 0, "%d assertion failures, listed above",
                    assertion_failures);
  assertions.done();
  delete top;
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
