// Registers and APB

#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "tb_root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;

namespace tb {

namespace {

// APB at the ports

bool mapped(uint32_t addr) {
  return addr % 4 == 0 && (addr <= MG_GTD_SKID_HIGH_WATER || (addr >= MG_GTD_ERRLOG_LEVEL && addr <= MG_GTD_ERRLOG_POP));
}

const uint32_t kReadable[] = {
    MG_GTD_ID,           MG_GTD_VERSION,          MG_GTD_CTRL,           MG_GTD_STATUS,        MG_GTD_IRQ_STATUS,
    MG_GTD_IRQ_ENABLE,   MG_GTD_CUR_TICK_LO,      MG_GTD_CUR_TICK_HI,    MG_GTD_NOW_TICK_LO,   MG_GTD_NOW_TICK_HI,
    MG_GTD_DATE,         MG_GTD_BUCKETS,          MG_GTD_SCRUB_INTERVAL, MG_GTD_POOL,          MG_GTD_FAULT_INFO,
    MG_GTD_LEVELS,       MG_GTD_CNT_EVENTS,       MG_GTD_CNT_REJECTED,   MG_GTD_CNT_STALE,     MG_GTD_CNT_REQUESTS,
    MG_GTD_CNT_ACCEPTS,  MG_GTD_CNT_STALE_REJECTS, MG_GTD_CNT_PROTOCOL,  MG_GTD_CNT_CORRECTED, MG_GTD_CNT_UNCORRECTABLE,
    MG_GTD_CNT_DROPPED,  MG_GTD_CNT_SCRUB_LISTS,  MG_GTD_CNT_SCRUB_MISMATCH, MG_GTD_CNT_ERRLOG_LOST,
    MG_GTD_SKID_HIGH_WATER, MG_GTD_ERRLOG_LEVEL,  MG_GTD_ERRLOG_INFO,    MG_GTD_ERRLOG_ORDER,  MG_GTD_ERRLOG_INDEX};

const uint32_t kReadOnly[] = {MG_GTD_ID,          MG_GTD_VERSION,     MG_GTD_STATUS,        MG_GTD_CUR_TICK_LO,
                              MG_GTD_NOW_TICK_HI, MG_GTD_BUCKETS,     MG_GTD_POOL,          MG_GTD_FAULT_INFO,
                              MG_GTD_LEVELS,      MG_GTD_CNT_EVENTS,  MG_GTD_CNT_REJECTED,  MG_GTD_CNT_SCRUB_LISTS,
                              MG_GTD_ERRLOG_LEVEL, MG_GTD_ERRLOG_INFO, MG_GTD_ERRLOG_INDEX, MG_GTD_SKID_HIGH_WATER};

std::map<uint32_t, uint32_t> read_all(Env& env) {
  std::map<uint32_t, uint32_t> values;
  for (uint32_t addr : kReadable) values[addr] = env.read(addr);
  return values;
}

void expect_same(const std::map<uint32_t, uint32_t>& before, const std::map<uint32_t, uint32_t>& after,
                 const char* what) {
  for (const auto& entry : before) {
    uint32_t now = after.at(entry.first);
    if (now != entry.second)
      throw Fail(format("register 0x%03x reads 0x%x %s, it read 0x%x before", entry.first, now, what, entry.second));
  }
}

// Drives APB cycle by cycle and checks apb_prdata, apb_pready and
// apb_pslverr in every cycle. Writes made here bypass the model, so they
// must be ones that change nothing.
class ApbProbe {
 public:
  explicit ApbProbe(Env& env) : env_(env) {}

  void idle(unsigned cycles) {
    for (unsigned k = 0; k < cycles; ++k) {
      Ports p = cycle(false, false, false, 0, 0);
      if (p.prdata || p.pready || p.pslverr)
        throw Fail(format("idle cycle %" PRIu64 ": apb_prdata 0x%x pready %d pslverr %d", p.at, p.prdata, p.pready,
                          p.pslverr));
    }
  }

  // Returns apb_prdata of the completing cycle
  uint32_t transfer(bool write, uint32_t addr, uint32_t data) {
    const char* kind = write ? "write" : "read";
    Ports p = cycle(true, false, write, addr, data);
    if (p.prdata || p.pready || p.pslverr)
      throw Fail(format("setup of a %s of 0x%03x at cycle %" PRIu64 ": apb_prdata 0x%x pready %d pslverr %d", kind,
                        addr, p.at, p.prdata, p.pready, p.pslverr));
    p = cycle(true, true, write, addr, data);
    if (p.prdata || p.pready || p.pslverr)
      throw Fail(format("first access cycle of a %s of 0x%03x at cycle %" PRIu64
                        ": apb_prdata 0x%x pready %d pslverr %d",
                        kind, addr, p.at, p.prdata, p.pready, p.pslverr));
    p = cycle(true, true, write, addr, data);
    if (!p.pready)
      throw Fail(format("apb_pready low in the second access cycle of a %s of 0x%03x at cycle %" PRIu64, kind, addr,
                        p.at));
    if (p.pslverr != !mapped(addr))
      throw Fail(format("apb_pslverr %d on a %s of %s address 0x%03x at cycle %" PRIu64, p.pslverr, kind,
                        mapped(addr) ? "mapped" : "unmapped", addr, p.at));
    if (write && p.prdata)
      throw Fail(format("apb_prdata 0x%x in the completing cycle of a write of 0x%03x at cycle %" PRIu64, p.prdata, addr,
                        p.at));
    env_.release_apb();
    return p.prdata;
  }

  // irq must hold this level in every cycle, or -1 for no check
  int irq_level = -1;

 private:
  struct Ports {
    uint64_t at;
    uint32_t prdata;
    bool pready, pslverr;
  };

  // The ports are what the cycle's own sample sees
  Ports cycle(bool select, bool enable, bool write, uint32_t addr, uint32_t data) {
    Env::ApbOutputs out = env_.drive_apb(select, enable, write, addr, data);
    Ports p{env_.cycle(), out.prdata, out.pready, out.pslverr};
    if (irq_level >= 0 && out.irq != bool(irq_level))
      throw Fail(format("irq %d at cycle %" PRIu64 " with IRQ_STATUS and IRQ_ENABLE unchanged", int(out.irq), p.at));
    env_.step();
    return p;
  }

  Env& env_;
};

std::vector<uint32_t> unmapped_addresses() {
  std::vector<uint32_t> list = {0x078, 0x07C, 0x094, 0x098, 0x0FC, 0x7FC, 0xFFC, 0xFF8, 0xA5C};
  for (uint32_t base : {MG_GTD_CTRL, MG_GTD_IRQ_STATUS, MG_GTD_IRQ_ENABLE, MG_GTD_DATE, MG_GTD_SCRUB_INTERVAL,
                        MG_GTD_ERRLOG_POP})
    for (uint32_t high : {0x100u, 0x200u, 0x400u, 0x800u, 0xF00u}) list.push_back(base | high);
  std::vector<uint32_t> unmapped;
  for (uint32_t addr : list)
    if (!mapped(addr)) unmapped.push_back(addr);
  return unmapped;
}

std::vector<uint32_t> unaligned_addresses() {
  std::vector<uint32_t> list;
  for (uint32_t base : {MG_GTD_CTRL, MG_GTD_IRQ_STATUS, MG_GTD_DATE, MG_GTD_SCRUB_INTERVAL, MG_GTD_ERRLOG_POP})
    for (uint32_t low : {1u, 2u, 3u}) list.push_back(base | low);
  return list;
}

}  // namespace

void test_registers(Env& env) {
  env.set_time_rate(0);
  env.init();
  env.write(MG_GTD_ID, 0);
  env.write(MG_GTD_VERSION, 0);
  env.write(MG_GTD_STATUS, 0xFF);
  env.write(MG_GTD_POOL, 0);
  expect_reg(env, MG_GTD_ID, MG_GTD_ID_VALUE, "ID after a write");
  expect_reg(env, MG_GTD_VERSION, MG_GTD_VERSION_VALUE, "VERSION after a write");
  expect_reg(env, MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE, "STATUS after a write");
  expect_reg(env, MG_GTD_POOL, 24, "POOL after a write");
  for (uint32_t addr : {0x078u, 0x07Cu, 0x094u, 0x100u, 0xFFCu}) {
    env.read(addr);
    if (!env.last_slverr()) throw Fail(format("no PSLVERR on unmapped 0x%03x", addr));
  }
  env.read(MG_GTD_ID);
  if (env.last_slverr()) throw Fail("PSLVERR on ID");
  env.write(MG_GTD_SCRUB_INTERVAL, 100);
  expect_reg(env, MG_GTD_SCRUB_INTERVAL, 100, "SCRUB_INTERVAL");
  env.write(MG_GTD_SCRUB_INTERVAL, 64);
  env.write(MG_GTD_IRQ_ENABLE, 0xFFFFFFFF);
  expect_reg(env, MG_GTD_IRQ_ENABLE, 0x7F, "IRQ_ENABLE reserved bits");
  env.write(MG_GTD_DATE, 0x1234);
  expect_reg(env, MG_GTD_DATE, 0x1234, "DATE before enable");

  env.send(Event::raw(0x3));
  env.send(Event::time_order(mg::kInsert, 5, 1, 0));
  env.wait_events_sent();
  env.run(100);
  expect_reg(env, MG_GTD_CNT_REJECTED, 2, "CNT_REJECTED before enable");
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_ERRLOG)) throw Fail("IRQ_STATUS.ERRLOG not set after a logged rejection");
  env.write(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_ERRLOG);
  expect_reg(env, MG_GTD_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  env.drain_errlog();
  env.write(MG_GTD_ERRLOG_POP, 1);
  expect_reg(env, MG_GTD_ERRLOG_LEVEL, 0, "ERRLOG_LEVEL after popping an empty log");

  env.write(MG_GTD_CTRL, MG_GTD_CTRL_COUNTER_CLEAR);
  expect_reg(env, MG_GTD_CTRL, 0, "CTRL after COUNTER_CLEAR");
  expect_reg(env, MG_GTD_CNT_REJECTED, 0, "CNT_REJECTED after COUNTER_CLEAR");

  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_REBUILD_REQ);
  env.run(16);
  expect_reg(env, MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN, "CTRL readback");
  expect_reg(env, MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE | MG_GTD_STATUS_ENABLED, "STATUS after enable");
  uint64_t cur = env.read_cur_tick();
  if (cur != env.now_tick()) throw Fail(format("CUR_TICK %" PRIu64 " after enable, now_tick %" PRIu64, cur, env.now_tick()));
  env.write(MG_GTD_DATE, 0x5555);
  expect_reg(env, MG_GTD_DATE, 0x1234, "DATE written after enable");
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);
  env.final_checks();
}

// COUNTER_CLEAR zeroes every counter at once, including those only errors,
// the scrubber and a rebuild move, and they count afresh from there. The
// error log keeps its entries.
void test_counter_clear(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  const uint32_t counters[] = {MG_GTD_CNT_EVENTS,        MG_GTD_CNT_REJECTED,  MG_GTD_CNT_STALE,
                               MG_GTD_CNT_REQUESTS,      MG_GTD_CNT_ACCEPTS,   MG_GTD_CNT_STALE_REJECTS,
                               MG_GTD_CNT_PROTOCOL,      MG_GTD_CNT_CORRECTED, MG_GTD_CNT_UNCORRECTABLE,
                               MG_GTD_CNT_DROPPED,       MG_GTD_CNT_SCRUB_LISTS, MG_GTD_CNT_SCRUB_MISMATCH,
                               MG_GTD_CNT_ERRLOG_LOST};
  const char* const names[] = {"CNT_EVENTS",   "CNT_REJECTED",     "CNT_STALE",          "CNT_REQUESTS",
                               "CNT_ACCEPTS",  "CNT_STALE_REJECTS", "CNT_PROTOCOL",      "CNT_CORRECTED",
                               "CNT_UNCORRECTABLE", "CNT_DROPPED", "CNT_SCRUB_LISTS",    "CNT_SCRUB_MISMATCH",
                               "CNT_ERRLOG_LOST"};
  const size_t count = sizeof counters / sizeof counters[0];
  far_orders(env, 1000, 12);
  uint64_t tick = safe_tick(env) + 6;
  for (unsigned h = 0; h < 6; ++h) insert_time(env, h, tick + h);
  env.wait_events_sent();
  run_to_tick(env, tick + 8);
  env.run(300);

  // A stale-reject of an order the book cancelled under its request
  Watch watch;
  watch.attach(env);
  mg::Request held = held_request(env, watch, 50, 20000);
  env.send(env.book.cancel(50, false, env.cycle()));
  env.wait_events_sent();
  env.inject_reply(reply_word(held, false), 2);
  env.run(100);
  detach(env);

  // Protocol error, stale event, lost log entries
  env.inject_reply(uint32_t(30) | 77u << 8 | 3u << 24);
  env.send(Event::remove(mg::kCancel, 1000, (env.book.find(1000)->gen + 1) & 0xFF));
  env.drain_errlog();
  for (int k = 0; k < 18; ++k) env.send(Event::raw(0x100ull * k));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();

  // Corrected on a CANCEL, then a scrub pass
  uint64_t word = env.peek(Ram::kInfo, 1001);
  env.run(8);
  if (env.peek(Ram::kInfo, 1001) != word) throw Fail("the info word of h=1001 is still changing");
  env.poke(Ram::kInfo, 1001, word ^ (1ull << (env.rng() % Env::ram_width(Ram::kInfo))));
  env.send(env.book.cancel(1001, false, env.cycle()));
  env.wait_events_sent();
  env.write(MG_GTD_SCRUB_INTERVAL, 0);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  env.run(10000);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);

  // Uncorrectable, and the rebuild after it
  strike_known(env, 1002, env.book.cancel(1002, false, env.cycle()), kFrontEnd);
  rebuild(env, Clearing::kReady);
  env.quiesce();
  env.check_counters();
  const uint32_t moved[] = {MG_GTD_CNT_EVENTS,       MG_GTD_CNT_REJECTED,  MG_GTD_CNT_STALE,
                            MG_GTD_CNT_REQUESTS,     MG_GTD_CNT_ACCEPTS,   MG_GTD_CNT_STALE_REJECTS,
                            MG_GTD_CNT_PROTOCOL,     MG_GTD_CNT_CORRECTED, MG_GTD_CNT_UNCORRECTABLE,
                            MG_GTD_CNT_SCRUB_LISTS,  MG_GTD_CNT_ERRLOG_LOST};
  for (uint32_t addr : moved) {
    size_t i = size_t(std::find(counters, counters + count, addr) - counters);
    if (!env.read(addr)) throw Fail(format("%s is still 0 before COUNTER_CLEAR", names[i]));
  }

  // Clear with three entries in the log
  for (int k = 0; k < 3; ++k) env.send(Event::raw(0x200ull * (k + 1)));
  env.wait_events_sent();
  env.run(200);
  uint32_t high_water = env.read(MG_GTD_SKID_HIGH_WATER);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_COUNTER_CLEAR);
  expect_reg(env, MG_GTD_CTRL, MG_GTD_CTRL_ENABLE, "CTRL after COUNTER_CLEAR");
  for (size_t i = 0; i < count; ++i) {
    uint32_t value = env.read(counters[i]);
    if (value) throw Fail(format("%s = %u after COUNTER_CLEAR", names[i], value));
  }
  expect_reg(env, MG_GTD_ERRLOG_LEVEL, 3, "ERRLOG_LEVEL after COUNTER_CLEAR");
  env.info(format("SKID_HIGH_WATER %u before COUNTER_CLEAR and %u after", high_water,
                  env.read(MG_GTD_SKID_HIGH_WATER)));
  env.drain_errlog();
  env.faults_injected = false;
  env.errors_injected = false;

  // Counting afresh
  env.set_time_rate(5000);
  tick = safe_tick(env) + 6;
  for (unsigned h = 100; h < 104; ++h) insert_time(env, h, tick);
  env.send(Event::raw(0x300));
  env.send(Event::remove(mg::kFill, 1003, (env.book.find(1003)->gen + 1) & 0xFF));
  env.wait_events_sent();
  run_to_tick(env, tick + 2);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  uint64_t scrub_from = env.apb_access_cycle();
  env.run(5000);
  uint32_t lists = env.read(MG_GTD_CNT_SCRUB_LISTS);
  uint64_t most = (env.apb_access_cycle() - scrub_from) / 7 + 1;
  if (!lists || lists > most)
    throw Fail(format("CNT_SCRUB_LISTS = %u %" PRIu64 " cycles after SCRUB_EN, expected 1 to %" PRIu64, lists,
                      env.apb_access_cycle() - scrub_from, most));
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);
  env.final_checks();
}

// Unmapped reads and writes end with PSLVERR and change nothing. Writes of
// reserved bits and of read-only registers end without it and change nothing
// either, and apb_prdata is 0 in every cycle but the last of a read. Most
// unmapped writes carry all ones to addresses that differ from CTRL,
// IRQ_STATUS, DATE, SCRUB_INTERVAL or ERRLOG_POP in high bits only, so a
// partial decode would show as a new DATE or ENABLE before the first enable,
// and as a cleared counter, a popped log entry or a dropped irq after it.
// Even seeds add the unaligned offsets of those registers.
void test_apb_unmapped_reserved(Env& env) {
  const unsigned date = 0x4321;
  env.set_time_rate(0);
  env.init();
  env.write_date(date);
  std::vector<uint32_t> unmapped = unmapped_addresses();
  if (env.options.seed % 2 == 0) {
    std::vector<uint32_t> unaligned = unaligned_addresses();
    unmapped.insert(unmapped.end(), unaligned.begin(), unaligned.end());
  }

  // Before the first enable, while DATE can still be written
  {
    ApbProbe probe(env);
    probe.irq_level = 0;
    for (int k = 0; k < 120; ++k) {
      if (k % 4 == 3) {
        static const uint32_t kChecked[][2] = {
            {MG_GTD_DATE, date}, {MG_GTD_CTRL, 0}, {MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE}, {MG_GTD_CNT_REJECTED, 0}};
        const uint32_t* reg = kChecked[env.rng() % 4];
        uint32_t value = probe.transfer(false, reg[0], 0);
        if (value != reg[1])
          throw Fail(format("register 0x%03x reads 0x%x before the first enable, expected 0x%x", reg[0], value, reg[1]));
      } else {
        probe.transfer(true, unmapped[env.rng() % unmapped.size()], env.rng() % 2 ? ~0u : uint32_t(env.rng()));
      }
      unsigned gap = unsigned(env.rng() % 3);
      if (gap) probe.idle(gap);
    }
    probe.idle(2);
  }
  expect_reg(env, MG_GTD_DATE, date, "DATE after unmapped writes before the first enable");
  expect_reg(env, MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE, "STATUS after unmapped writes before the first enable");
  env.enable();
  env.book.timing = {2, 6, false};

  // Visible state for a stray write to hit
  far_orders(env, 1000, 6);
  for (int k = 0; k < 3; ++k) env.send(Event::raw(0x100ull * (k + 1)));
  env.inject_reply(uint32_t(9) | 55u << 8 | 2u << 24);
  env.wait_events_sent();
  env.run(300);
  env.write(MG_GTD_SCRUB_INTERVAL, 100);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_PROTOCOL);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if ((irq & (MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_PROTOCOL)) != (MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_PROTOCOL))
    throw Fail(format("IRQ_STATUS = 0x%x before the test, expected ERRLOG and PROTOCOL", irq));
  std::map<uint32_t, uint32_t> before = read_all(env);
  if (before[MG_GTD_ERRLOG_LEVEL] != 3 || !before[MG_GTD_CNT_EVENTS] || !before[MG_GTD_CNT_PROTOCOL])
    throw Fail("the error log, CNT_EVENTS and CNT_PROTOCOL must hold something before the test");

  // Reserved bits through the ordinary driver, with the model told
  const uint32_t ctrl_reserved = ~(MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_REBUILD_REQ |
                                   MG_GTD_CTRL_COUNTER_CLEAR);
  for (int k = 0; k < 4; ++k) {
    uint32_t reserved = ctrl_reserved & uint32_t(k == 0 ? ~0ull : env.rng());
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | reserved);
    if (env.last_slverr()) throw Fail(format("PSLVERR on a write of CTRL with reserved bits 0x%08x", reserved));
    expect_reg(env, MG_GTD_CTRL, MG_GTD_CTRL_ENABLE, "CTRL written with reserved bits set");
    uint32_t junk = uint32_t(env.rng()) | 0x10000u;
    env.write(MG_GTD_SCRUB_INTERVAL, (junk & 0xFFFF0000u) | 100);
    if (env.last_slverr()) throw Fail("PSLVERR on a write of SCRUB_INTERVAL with reserved bits");
  }
  env.run(500);
  std::map<uint32_t, uint32_t> after = read_all(env);
  expect_same(before, after, "after writes of reserved bits of CTRL and SCRUB_INTERVAL");

  // Cycle by cycle
  ApbProbe probe(env);
  probe.irq_level = 1;
  unsigned reads = 0, stray = 0;
  for (int k = 0; k < 400; ++k) {
    unsigned pick = unsigned(env.rng() % 100);
    if (pick < 35) {
      uint32_t addr = kReadable[env.rng() % (sizeof kReadable / sizeof kReadable[0])];
      uint32_t value = probe.transfer(false, addr, uint32_t(env.rng()));
      if (value != before[addr])
        throw Fail(format("read of 0x%03x at cycle %" PRIu64 " returned 0x%x, it holds 0x%x", addr, env.cycle() - 1,
                          value, before[addr]));
      ++reads;
    } else if (pick < 55) {
      probe.transfer(false, unmapped[env.rng() % unmapped.size()], 0);
      ++stray;
    } else if (pick < 80) {
      uint32_t value = env.rng() % 3 ? ~0u : uint32_t(env.rng());
      probe.transfer(true, unmapped[env.rng() % unmapped.size()], value);
      ++stray;
    } else if (pick < 90) {
      probe.transfer(true, kReadOnly[env.rng() % (sizeof kReadOnly / sizeof kReadOnly[0])], ~0u);
    } else {
      // Reserved bits only, around the values the registers hold
      switch (env.rng() % 3) {
        case 0: probe.transfer(true, MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | (ctrl_reserved & uint32_t(env.rng()))); break;
        case 1: probe.transfer(true, MG_GTD_SCRUB_INTERVAL, (uint32_t(env.rng()) & 0xFFFF0000u) | 100); break;
        default:
          probe.transfer(true, MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_PROTOCOL | (uint32_t(env.rng()) << 7));
          break;
      }
    }
    unsigned gap = unsigned(env.rng() % 4);
    if (gap) probe.idle(gap);
  }

  // A read right behind a write sees the new value
  for (int k = 0; k < 16; ++k) {
    uint32_t value = uint32_t(env.rng() % 0x10000);
    probe.transfer(true, MG_GTD_SCRUB_INTERVAL, (uint32_t(env.rng()) & 0xFFFF0000u) | value);
    uint32_t seen = probe.transfer(false, MG_GTD_SCRUB_INTERVAL, 0);
    if (seen != value)
      throw Fail(format("SCRUB_INTERVAL reads 0x%x right behind a write of 0x%x", seen, value));
  }
  probe.transfer(true, MG_GTD_SCRUB_INTERVAL, 100);
  probe.idle(4);
  env.info(format("%u mapped reads and %u unmapped transfers at the ports, %zu unmapped addresses", reads, stray,
                  unmapped.size()));
  after = read_all(env);
  expect_same(before, after, "after the unmapped and read-only transfers");

  env.write(MG_GTD_IRQ_STATUS, 0x7F);
  env.write(MG_GTD_SCRUB_INTERVAL, 64);
  env.final_checks();
}

// IRQ_STATUS with every bit set, each of ERRLOG_LOST, CORRECTED,
// REBUILD_READY, PROTOCOL and SCRUB_MISMATCH cleared alone in a seeded order.
// A write of 0 or of reserved bits changes nothing, and irq follows the bits
// that IRQ_ENABLE selects.
void test_irq_w1c_bits(Env& env) {
  const Layout& l = layout();
  start(env, 0);
  env.book.timing = {2, 6, false};
  far_orders(env, 1000, 12);
  const unsigned bucket = 2 + unsigned(env.options.seed % 5);
  for (unsigned h = 3000; h < 3020; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  env.wait_events_sent();
  env.run(300);

  // ERRLOG and ERRLOG_LOST
  for (int k = 0; k < 18; ++k) env.send(Event::raw(0x100ull * (k + 1)));
  env.wait_events_sent();
  env.run(300);

  // PROTOCOL
  env.inject_reply(uint32_t(12) | 77u << 8 | 4u << 24);
  env.run(50);

  // CORRECTED on a CANCEL
  uint64_t word = env.peek(Ram::kInfo, 1001);
  env.run(8);
  if (env.peek(Ram::kInfo, 1001) != word) throw Fail("the info word of h=1001 is still changing");
  env.poke(Ram::kInfo, 1001, word ^ (1ull << (env.rng() % Env::ram_width(Ram::kInfo))));
  env.send(env.book.cancel(1001, false, env.cycle()));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();

  // SCRUB_MISMATCH and FAULT from a count one above the list length
  unsigned list = list_of(env, 3000);
  uint64_t entry = clean_data(env, Ram::kSlots, list);
  uint64_t count = field(entry, l.count_lsb, l.count_w);
  write_data(env, Ram::kSlots, list, with_field(entry, l.count_lsb, l.count_w, count + 1));
  env.write(MG_GTD_SCRUB_INTERVAL, 0);
  scrub_on(env, true);
  uint64_t end = env.cycle() + 200000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail("no FAULT from the planted count");
    env.run(30);
  }
  env.model.enter_fault(env.cycle());
  uint32_t info = env.read(MG_GTD_FAULT_INFO);
  if (info != 0x302u) throw Fail(format("FAULT_INFO = 0x%x after the planted count, expected 0x302", info));

  // REBUILD_READY
  env.drain_errlog();
  request_rebuild(env, Clearing::kReady, MG_GTD_CTRL_ENABLE);
  wait_rebuild_ready(env, 200000, Clearing::kReady, 8);
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.run(500);

  uint32_t expected = env.read(MG_GTD_IRQ_STATUS);
  if (expected != 0x7F) throw Fail(format("IRQ_STATUS = 0x%x with every source raised, expected 0x7f", expected));

  // One bit at a time
  std::vector<unsigned> bits = {2, 3, 4, 5, 6};
  std::shuffle(bits.begin(), bits.end(), env.rng);
  for (unsigned bit : bits) {
    const uint32_t mask = 1u << bit;
    const char* name = bit == 2 ? "ERRLOG_LOST" : bit == 3 ? "CORRECTED" : bit == 4 ? "REBUILD_READY"
                                               : bit == 5 ? "PROTOCOL"    : "SCRUB_MISMATCH";
    env.write(MG_GTD_IRQ_ENABLE, mask);
    env.write(MG_GTD_IRQ_STATUS, 0);
    expect_reg(env, MG_GTD_IRQ_STATUS, expected, format("IRQ_STATUS after a write of 0 (%s next)", name).c_str());
    env.write(MG_GTD_IRQ_STATUS, (uint32_t(env.rng()) << 7) & ~0x7Fu);
    expect_reg(env, MG_GTD_IRQ_STATUS, expected, "IRQ_STATUS after a write of reserved bits");
    env.write(MG_GTD_IRQ_STATUS, mask | ((uint32_t(env.rng()) << 7) & ~0x7Fu));
    expected &= ~mask;
    expect_reg(env, MG_GTD_IRQ_STATUS, expected, format("IRQ_STATUS after clearing %s", name).c_str());
    env.write(MG_GTD_IRQ_STATUS, mask);
    expect_reg(env, MG_GTD_IRQ_STATUS, expected, format("IRQ_STATUS after clearing %s twice", name).c_str());
    env.write(MG_GTD_IRQ_ENABLE, 0x7F);
    env.read(MG_GTD_IRQ_STATUS);
  }
  if (expected != (MG_GTD_IRQ_FAULT | MG_GTD_IRQ_ERRLOG))
    throw Fail(format("IRQ_STATUS = 0x%x left, expected FAULT and ERRLOG", expected));
  env.write(MG_GTD_IRQ_STATUS, expected);
  expect_reg(env, MG_GTD_IRQ_STATUS, 0, "IRQ_STATUS after clearing FAULT and ERRLOG");
  env.write(MG_GTD_IRQ_ENABLE, 0);

  // The final checks expect no mismatch, so the counters restart here
  env.clear_counters();
  env.final_checks();
}

// APB transfers set up in the first four cycles after rst_n rises. A setup
// in either of the first two is held over and ends with one set up in the
// third, so each of them completes in the fifth cycle, and later setups keep
// their three cycles. Resets come during the init pass, right behind the
// last transfer and on an initialized block.
void test_apb_setup_after_reset(Env& env) {
  struct Case {
    unsigned delay;
    bool write;
    unsigned when;
  };
  enum When : unsigned { kInInit, kBehind, kReady };
  const char* when_names[] = {"during the init pass", "right behind the last transfer", "on an initialized block"};
  std::vector<Case> cases;
  for (unsigned delay = 0; delay < 4; ++delay)
    for (bool write : {false, true})
      for (unsigned when : {kInInit, kBehind, kReady}) cases.push_back({delay, write, when});
  std::shuffle(cases.begin(), cases.end(), env.rng);

  struct Readable {
    const char* name;
    uint32_t addr, value;
  };
  const Readable reads[] = {{"SCRUB_INTERVAL", MG_GTD_SCRUB_INTERVAL, 64},
                            {"ID", MG_GTD_ID, MG_GTD_ID_VALUE},
                            {"VERSION", MG_GTD_VERSION, MG_GTD_VERSION_VALUE}};
  env.set_time_rate(5000);
  env.reset_dut();
  unsigned held = 0, rounds = 0;
  for (const Case& c : cases) {
    if (c.when == kInInit) env.run(env.rng() % 3000);
    if (c.when == kReady) {
      env.reset_dut();
      env.wait_ready();
      if (env.rng() % 2) env.enable();
    }
    unsigned low = 1 + unsigned(env.rng() % 8);
    env.reset_dut(low);
    uint64_t rise = env.cycle();
    env.run(c.delay);

    // Transfer under test
    uint64_t setup = env.cycle();
    uint64_t end = c.delay < 2 ? rise + 4 : setup + 2;
    std::string name = format("round %u, %s set up in cycle %u after rst_n rose %s, after %u cycles in reset", rounds,
                              c.write ? "write" : "read", c.delay + 1, when_names[c.when], low);
    const Readable& r = reads[rounds % 3];
    uint32_t value = uint32_t(env.rng());
    uint32_t got = 0;
    if (c.write) {
      while ((value & 0xFFFF) == 64) value = uint32_t(env.rng());
      env.write(MG_GTD_SCRUB_INTERVAL, value);
    } else {
      got = env.read(r.addr);
    }
    uint64_t ready = env.cycle() - 1;
    if (ready != end)
      throw Fail(format("%s: apb_pready high in cycle %" PRIu64 " (%" PRIu64 " cycles), expected %" PRIu64
                        " (%" PRIu64 " cycles)",
                        name.c_str(), ready, ready - setup + 1, end, end - setup + 1));
    if (!c.write && got != r.value)
      throw Fail(format("%s: %s reads 0x%x, expected 0x%x", name.c_str(), r.name, got, r.value));
    if (env.last_slverr()) throw Fail(name + ": apb_pslverr with apb_pready");

    // Next transfer right behind, three cycles long
    setup = env.cycle();
    uint32_t back = env.read(MG_GTD_SCRUB_INTERVAL);
    uint32_t expect = c.write ? value & 0xFFFF : 64;
    if (env.cycle() - setup != 3)
      throw Fail(format("%s: the read behind it took %" PRIu64 " cycles", name.c_str(), env.cycle() - setup));
    if (back != expect)
      throw Fail(format("%s: SCRUB_INTERVAL reads 0x%x behind it, expected 0x%x", name.c_str(), back, expect));
    held += c.delay < 2;
    ++rounds;
  }

  // The last reset ends in a full initialization with every reset value
  env.reset_dut(1 + unsigned(env.rng() % 8));
  env.wait_ready();
  env.enable();
  uint64_t tick = safe_tick(env) + 2;
  for (unsigned h = 0; h < 4; ++h) insert_time(env, 200 + h, tick + h);
  run_to_tick(env, tick + 6);
  env.final_checks();
  env.info(format("%u rounds, %u of them set up while the block was still in reset", rounds, held));
}

}  // namespace tb
