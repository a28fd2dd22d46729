// Scrubber spacing and round starts, APB errors and W1C, the date wrap and empty waiting closes

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

void expect_pool(Env& env, const char* what) {
  uint32_t pool = env.read(MG_GTD_POOL);
  mg::Counter expect = env.model.pool(env.apb_access_cycle());
  if (!expect.contains(pool)) throw Fail(format("POOL = %u %s, the model expects %s", pool, what, expect.text().c_str()));
}

// Scrubber

constexpr uint32_t kLists = 512;

uint64_t step_spacing(unsigned interval) { return std::max<uint64_t>(interval + 1, 7); }

struct ScrubSample {
  uint64_t cycle;
  uint32_t count;
};

uint32_t scrub_lists(Env& env) { return env.read(MG_GTD_CNT_SCRUB_LISTS); }

// Reads CNT_SCRUB_LISTS back to back until it reaches target
std::vector<ScrubSample> poll_scrub(Env& env, uint32_t target, uint64_t limit, const char* what) {
  std::vector<ScrubSample> samples;
  uint64_t end = env.cycle() + limit;
  for (;;) {
    uint32_t count = scrub_lists(env);
    samples.push_back({env.apb_access_cycle(), count});
    if (count >= target) return samples;
    if (env.cycle() >= end)
      throw Fail(format("CNT_SCRUB_LISTS = %u after %" PRIu64 " cycles waiting for %s (%u)", count, limit, what, target));
  }
}

// Every list finished between two reads was finished by a step of its own,
// so n lists counted between reads a and b need (n - 1) step gaps inside
// b - a - 1 cycles. We try every pair of count changes, which also holds the
// whole round to 511 gaps.
void check_spacing(const std::vector<ScrubSample>& samples, uint64_t spacing, const std::string& what) {
  struct Change {
    uint64_t before_cycle, after_cycle;
    uint32_t before, after;
  };
  std::vector<Change> changes;
  for (size_t k = 1; k < samples.size(); ++k) {
    if (samples[k].count < samples[k - 1].count)
      throw Fail(format("%s: CNT_SCRUB_LISTS fell from %u to %u", what.c_str(), samples[k - 1].count, samples[k].count));
    if (samples[k].count != samples[k - 1].count)
      changes.push_back({samples[k - 1].cycle, samples[k].cycle, samples[k - 1].count, samples[k].count});
  }
  for (size_t p = 0; p < changes.size(); ++p)
    for (size_t q = p; q < changes.size(); ++q) {
      uint64_t lists = changes[q].after - changes[p].before;
      uint64_t window = changes[q].after_cycle - changes[p].before_cycle;
      if ((lists - 1) * spacing > window - 1)
        throw Fail(format("%s: %" PRIu64 " lists finished between the reads at cycles %" PRIu64 " and %" PRIu64
                          " (CNT_SCRUB_LISTS %u to %u), steps at least %" PRIu64 " cycles apart need %" PRIu64,
                          what.c_str(), lists, changes[p].before_cycle, changes[q].after_cycle, changes[p].before,
                          changes[q].after, spacing, (lists - 1) * spacing + 1));
    }
}

// Counts that stood for at least threshold cycles while CNT_SCRUB_LISTS rose
// to until. A long list holds the count at the number of lists the round
// finished ahead of it.
std::vector<uint32_t> long_counts(Env& env, uint32_t until, uint64_t threshold, uint64_t limit, const char* what) {
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> seen;
  uint64_t end = env.cycle() + limit;
  for (;;) {
    uint32_t count = scrub_lists(env);
    uint64_t at = env.apb_access_cycle();
    auto it = seen.find(count);
    if (it == seen.end()) seen[count] = {at, at};
    else it->second.second = at;
    if (count >= until) break;
    if (env.cycle() >= end)
      throw Fail(format("CNT_SCRUB_LISTS = %u after %" PRIu64 " cycles waiting for %s (%u)", count, limit, what, until));
    env.run(13);
  }
  std::vector<uint32_t> values;
  for (const auto& entry : seen)
    if (entry.second.second - entry.second.first >= threshold) values.push_back(entry.first);
  return values;
}

std::string list_text(const std::vector<uint32_t>& values) {
  std::string text;
  for (uint32_t v : values) text += (text.empty() ? "" : " ") + std::to_string(v);
  return text.empty() ? "none" : text;
}

void scrub_on(Env& env, bool on) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | (on ? MG_GTD_CTRL_SCRUB_EN : 0));
}

}  // namespace

// On an idle, empty block every list is one step, so CNT_SCRUB_LISTS shows
// every step. Steps must keep max(SCRUB_INTERVAL + 1, 7) cycles apart, and a
// round of 512 steps must end within 512 x (spacing + 64) cycles because
// nothing else wants the list slots. SCRUB_INTERVAL is written with its
// reserved bits set, which must change neither the value read nor the pace.
// A last interval above 4,096 is measured over 40 lists only.
void test_scrub_step_spacing(Env& env) {
  static const unsigned kIntervals[3][3] = {{0, 6, 64}, {3, 7, 150}, {5, 8, 33}};
  const unsigned* intervals = kIntervals[env.options.seed % 3];
  start(env, 0);
  for (int phase = 0; phase < 3; ++phase) {
    const unsigned interval = intervals[phase];
    const uint64_t spacing = step_spacing(interval);

    // New interval with the scrubber paused
    scrub_on(env, false);
    env.run(300);
    uint32_t junk = uint32_t(env.rng() % 0xFFFF + 1) << 16;
    env.write(MG_GTD_SCRUB_INTERVAL, junk | interval);
    if (env.last_slverr()) throw Fail("PSLVERR on a write of SCRUB_INTERVAL");
    expect_reg(env, MG_GTD_SCRUB_INTERVAL, interval, "SCRUB_INTERVAL written with reserved bits set");
    uint32_t paused = scrub_lists(env);
    env.run(200);
    if (scrub_lists(env) != paused) throw Fail("CNT_SCRUB_LISTS moves with SCRUB_EN clear");
    scrub_on(env, true);

    // Two whole rounds from the next round boundary
    const uint64_t round_limit = kLists * (spacing + 64);
    uint32_t first = (paused / kLists + 1) * kLists;
    if (first - paused < 3) first += kLists;
    poll_scrub(env, first, 2 * round_limit + 1000, "the next round boundary");
    std::vector<ScrubSample> samples = poll_scrub(env, first + 2 * kLists, 2 * round_limit + 1000, "two rounds");
    std::string what = format("SCRUB_INTERVAL %u", interval);
    check_spacing(samples, spacing, what);

    uint64_t starts[3] = {0, 0, 0};
    for (int r = 0; r < 3; ++r)
      starts[r] = std::find_if(samples.begin(), samples.end(),
                               [&](const ScrubSample& s) { return s.count >= first + r * kLists; })->cycle;
    for (int r = 0; r < 2; ++r) {
      uint64_t cycles = starts[r + 1] - starts[r];
      if (cycles > round_limit + 3)
        throw Fail(format("%s: a round of an idle block took %" PRIu64 " cycles, the bound is %" PRIu64, what.c_str(),
                          cycles, round_limit));
      if (cycles + 3 < (kLists - 1) * spacing)
        throw Fail(format("%s: a round of an idle block took %" PRIu64 " cycles, below %" PRIu64, what.c_str(), cycles,
                          (kLists - 1) * spacing));
      env.info(format("%s: round of %" PRIu64 " cycles, %.2f per step", what.c_str(), cycles, double(cycles) / kLists));
    }
  }

  // A wide interval over part of a round, so every bit of the field counts
  const unsigned wide = 0x1000 + unsigned(env.rng() % 0x100);
  const uint32_t part = 40;
  scrub_on(env, false);
  env.run(300);
  env.write(MG_GTD_SCRUB_INTERVAL, wide);
  uint32_t from = scrub_lists(env) + 2;
  scrub_on(env, true);
  poll_scrub(env, from, 4 * (wide + 65), "the first lists at the wide interval");
  std::vector<ScrubSample> samples = poll_scrub(env, from + part, (part + 2) * (wide + 65), "lists at the wide interval");
  std::string what = format("SCRUB_INTERVAL %u", wide);
  check_spacing(samples, wide + 1, what);
  uint64_t cycles = samples.back().cycle - samples.front().cycle;
  if (cycles > (part + 1) * (wide + 1 + 64))
    throw Fail(format("%s: %u lists of an idle block took %" PRIu64 " cycles", what.c_str(), part, cycles));
  env.info(format("%s: %u lists in %" PRIu64 " cycles", what.c_str(), part, cycles));
  scrub_on(env, false);
  env.final_checks();
}

// A DAY list of 1,200 orders holds CNT_SCRUB_LISTS still at its place in the
// round, which gives the walk position at the ports. A COUNTER_CLEAR in
// mid-round zeroes the count and leaves the walk where it is. After a rebuild
// the walk starts again at list 0, so the long list comes X lists after
// SNAP_END, where X is its place in the rounds after reset.
void test_scrub_round_restart(Env& env) {
  const unsigned bucket = 1 + unsigned(env.options.seed % 7);
  const unsigned orders = 1200;
  const uint64_t spacing = step_spacing(0);
  const uint64_t threshold = orders * spacing / 2;
  const uint64_t round_limit = (kLists + 2 * orders) * (spacing + 64);
  start(env, 0);
  far_orders(env, 2000, 8);
  for (unsigned h = 0; h < orders; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent();
  env.run(300);
  env.write(MG_GTD_SCRUB_INTERVAL, 0);
  scrub_on(env, true);

  // Place of the long list in the first two rounds
  std::vector<uint32_t> found = long_counts(env, 2 * kLists + 1, threshold, 3 * round_limit, "two rounds");
  if (found.size() != 2 || found[1] != found[0] + kLists || found[0] >= kLists)
    throw Fail(format("the %u-order list held CNT_SCRUB_LISTS at %s in the first two rounds", orders,
                      list_text(found).c_str()));
  const uint32_t place = found[0];
  if (place < 3) throw Fail(format("the long list is list %u of its round, too close to list 0 for this test", place));
  env.info(format("the long list of bucket %u is list %u of a round", bucket, place));

  // Counter clear in mid-round
  std::vector<uint32_t> candidates;
  if (env.options.seed % 2) {
    uint32_t target = 2 * kLists + place;
    poll_scrub(env, target, 2 * round_limit, "the long list in round 3");
    env.run(200);
    uint32_t count = scrub_lists(env);
    if (count != target) throw Fail(format("CNT_SCRUB_LISTS = %u 200 cycles into the long list, expected %u", count, target));
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_COUNTER_CLEAR);
    candidates.push_back(0);
    env.info("COUNTER_CLEAR while the walk is on the long list");
  } else {
    uint32_t position = (place + 100 + uint32_t(env.rng() % 250)) % kLists;
    if (position >= kLists - 2 || position < 3) position = 5;
    poll_scrub(env, 2 * kLists + position, 2 * round_limit, "the clear position in round 3");
    uint32_t count = scrub_lists(env);
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_COUNTER_CLEAR);
    // One list can finish between the read and the clear, and one in the
    // clear's own cycle may land on either side of it
    for (int d = -2; d <= 1; ++d) candidates.push_back(uint32_t(int(place + 2 * kLists) - int(count) + d) % kLists);
    env.info(format("COUNTER_CLEAR at CNT_SCRUB_LISTS %u, the walk on list %u", count, count % kLists));
  }
  uint32_t highest = *std::max_element(candidates.begin(), candidates.end());
  found = long_counts(env, highest + kLists + 1, threshold, 3 * round_limit, "two rounds after COUNTER_CLEAR");
  bool clear_ok = found.size() == 2 && found[1] == found[0] + kLists &&
                  std::find(candidates.begin(), candidates.end(), found[0]) != candidates.end();
  if (!clear_ok)
    throw Fail(format("after COUNTER_CLEAR the long list held CNT_SCRUB_LISTS at %s, expected one of %s and 512 more",
                      list_text(found).c_str(), list_text(candidates).c_str()));
  const uint32_t stall = found[1];

  // Fault while the walk is on the long list, then a rebuild
  uint32_t target = stall + kLists;
  poll_scrub(env, target, 2 * round_limit, "the long list before the fault");
  strike_known(env, 2003, env.book.cancel(2003, false, env.cycle()), kFrontEnd);
  uint32_t at_fault = scrub_lists(env);
  if (at_fault != target)
    throw Fail(format("CNT_SCRUB_LISTS = %u in FAULT, the walk was on the long list at %u", at_fault, target));
  env.drain_errlog();
  request_rebuild(env, Clearing::kReady, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  wait_rebuild_ready(env, 200000, Clearing::kReady, 8);
  uint32_t ready = scrub_lists(env);
  if (ready != at_fault) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u in FAULT", at_fault, ready));
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);

  found = long_counts(env, at_fault + place + kLists + 40, threshold, 3 * round_limit, "two rounds after SNAP_END");
  if (found.size() != 2 || found[0] != at_fault + place || found[1] != found[0] + kLists)
    throw Fail(format("after SNAP_END at CNT_SCRUB_LISTS %u the long list held the count at %s, expected %u and %u "
                      "(list %u of rounds from list 0)",
                      at_fault, list_text(found).c_str(), at_fault + place, at_fault + place + kLists, place));
  scrub_on(env, false);
  env.final_checks();
}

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

// Trading dates across 0xFFFF to 0x0000. GTD orders are filed on every ring
// date around the wrap, and 40 CLOSE and ROLL pairs carry D through it. Each
// CLOSE after a ROLL must send exactly the GTD orders of the new date, in
// insertion order and with the date as key, and then the DAY order of the
// bucket. Inserts for D and for D + 33 are rejected at every step.
void test_roll_date_wrap(Env& env) {
  const unsigned first = 0x10000u - 2 - unsigned(env.options.seed % 3);
  start(env, 5000, first);
  env.book.timing = {2, 10, true};
  RequestLog log;
  log.attach(env);
  std::map<unsigned, std::vector<unsigned>> gtd;
  unsigned handle = 0;
  auto insert_gtd = [&](unsigned date) {
    date &= 0xFFFF;
    env.send(env.book.insert_gtd(handle, date, env.cycle()));
    gtd[date].push_back(handle++);
  };

  std::vector<unsigned> offsets;
  for (unsigned offset = 1; offset <= 32; ++offset) offsets.insert(offsets.end(), 2, offset);
  std::shuffle(offsets.begin(), offsets.end(), env.rng);
  for (unsigned offset : offsets) insert_gtd(first + offset);
  env.wait_events_sent();

  for (unsigned round = 0; round < 40; ++round) {
    const unsigned bucket = round % 8;
    const unsigned date = (env.model.date() + 1) & 0xFFFF;
    size_t seen_from = log.seen.size();
    env.send(Event::close(bucket));
    env.send(Event::roll(date, bucket));
    expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL of D + 1");
    insert_gtd(date + 32);
    if (env.rng() % 2) insert_gtd(date + 1 + env.rng() % 32);
    env.send(Event::gtd_order(mg::kInsert, 60000, 1, date));
    expect_outcome(env, newest(env), mg::kRejected, mg::kErrDateRange, "GTD insert for D");
    env.send(Event::gtd_order(mg::kInsert, 60001, 1, (date + 33) & 0xFFFF));
    expect_outcome(env, newest(env), mg::kRejected, mg::kErrDateRange, "GTD insert for D + 33");
    unsigned day = handle++;
    env.send(env.book.insert_day(day, bucket, env.cycle()));
    env.send(Event::close(bucket));
    env.wait_events_sent();
    env.wait_until([&] { return env.model.undrained_closes() == 0 && env.outstanding() == 0; }, 20000,
                   "the CLOSE lists to drain");
    env.run(100);
    expect_reg(env, MG_GTD_DATE, date, "DATE after the ROLL");

    std::vector<unsigned> expected = gtd[date];
    expected.push_back(day);
    std::vector<unsigned> seen;
    for (size_t k = seen_from; k < log.seen.size(); ++k) {
      const mg::Request& q = log.seen[k].second;
      seen.push_back(q.handle);
      uint32_t key = q.cls == mg::kGtd ? date : bucket;
      if (q.cls != (q.handle == day ? mg::kDay : mg::kGtd) || q.key != key)
        throw Fail(format("h=%u requested with class %u and key 0x%x after the ROLL of 0x%04x", q.handle, q.cls, q.key,
                          date));
    }
    expect_sequence(seen, expected, format("CLOSE %u after the ROLL of 0x%04x", bucket, date));
    gtd.erase(date);
    env.drain_errlog();
  }
  if (env.model.date() != ((first + 40) & 0xFFFF)) throw Fail("DATE did not advance through 40 rolls");
  env.info(format("DATE from 0x%04x to 0x%04x, %zu requests checked", first, env.model.date(), log.seen.size()));
  env.final_checks();
}

// CLOSEs of empty buckets that wait for close ticks ahead keep their pool
// lists, so a ROLL behind them takes fresh lists and POOL stays low until
// each waiting CLOSE leaves the close FIFO. POOL is read against the model
// after each step and at every tick up to the last close tick.
void test_pool_empty_close(Env& env) {
  static const unsigned kClosed[3] = {1, 3, 8};
  const unsigned closed = kClosed[env.options.seed % 3];
  start(env, 5000, 300);
  env.book.timing = {2, 10, true};
  uint64_t rate = freeze_time(env);
  uint64_t cur = env.model.cur_lo();
  expect_pool(env, "at the start");

  std::vector<unsigned> buckets = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(buckets.begin(), buckets.end(), env.rng);
  buckets.resize(closed);
  uint64_t tick = cur + 20;
  for (int round = 0; round < 3; ++round) {
    for (unsigned b : buckets) {
      tick += 3 + env.rng() % 5;
      env.send(Event::close(b, expiry_in(env, tick)));
      expect_outcome(env, newest(env), mg::kEffect, 0, "CLOSE of an empty bucket for a tick ahead");
    }
    env.run(200);
    expect_pool(env, format("with %u empty CLOSEs waiting, round %d", closed, round).c_str());
    const unsigned named = buckets[env.rng() % closed];
    env.send(Event::roll(env.model.date() + 1, named));
    env.wait_events_sent();
    env.run(200);
    expect_pool(env, format("after the ROLL of round %d", round).c_str());
    expect_reg(env, MG_GTD_BUCKETS, env.model.buckets_open_mask(), "BUCKETS after the ROLL");
    env.drain_errlog();
  }

  // One tick at a time through the close ticks. The model knows POOL only
  // for a cur it has seen, so cur is read before every POOL read. We then
  // wait 64 cycles, because the list of a CLOSE due at that tick comes back
  // a few cycles after CUR_TICK shows the tick and the model has no window
  // for that.
  uint64_t reads = 0;
  for (uint64_t t = cur + 1; t <= tick + 2; ++t) {
    env.jump_time(t * kNsPerTick + 1);
    env.settle_time();
    sync_cur(env, 16);
    env.run(64);
    expect_pool(env, format("with cur at %" PRIu64 " and the last close tick %" PRIu64, t, tick).c_str());
    ++reads;
  }
  env.info(format("%" PRIu64 " POOL reads while the closes left", reads));
  env.set_time_rate(rate);
  env.send(Event::close(buckets[0]));
  env.wait_events_sent();
  env.final_checks();
}

}  // namespace tb
