// Checks the front end's reference tick and edge: the edge is always the
// tick times 10^6, before the enable the tick is now_tick of the cycle
// before, and after it the tick is a value that cur held in the last 182
// cycles.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>

#include "Vmg_frontend.h"
#include "Vmg_frontend___024root.h"
#include "verilated.h"

namespace {

typedef unsigned __int128 u128;

const uint64_t kNsPerTick = 1000000;
const uint64_t kMaxTick = UINT64_MAX / kNsPerTick;
const size_t kLag = 182;

struct Bench {
  Vmg_frontend top;
  std::mt19937_64 rng{0x52454654u};
  std::deque<uint64_t> curs;
  uint64_t now = 0;
  uint64_t now_q = 0;
  uint64_t cur = 0;
  uint64_t previous_now = 0;
  uint64_t checked = 0;
  uint64_t failed = 0;

  void fail(const char *what) {
    if (failed < 10) {
      std::printf("%s: tick %llu edge %llu now %llu cur %llu\n", what,
                  (unsigned long long)top.rootp->mg_frontend__DOT__fe_ref_tick,
                  (unsigned long long)top.rootp->mg_frontend__DOT__fe_ref_scaled << 6,
                  (unsigned long long)now, (unsigned long long)cur);
    }
    failed++;
  }

  // One cycle with cur following now_tick two cycles late until the start
  void cycle(bool started) {
    top.te_now_tick = now;
    top.te_edge_ns = now * kNsPerTick;
    top.te_cur = cur;
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
    curs.push_front(cur);
    if (curs.size() > kLag) curs.pop_back();

    uint64_t tick = top.rootp->mg_frontend__DOT__fe_ref_tick;
    uint64_t edge = (uint64_t)top.rootp->mg_frontend__DOT__fe_ref_scaled << 6;
    checked++;
    if ((u128)tick * kNsPerTick != edge) fail("edge is not tick * 10^6");
    if (!started && tick != now) fail("tick is not now_tick before the enable");
    if (started) {
      bool seen = false;
      for (uint64_t held : curs) seen = seen || held == tick;
      if (!seen) fail("tick is no recent cur");
    }
    if (!started) {
      cur = now_q;
      now_q = now;
    }
  }

  void run(uint64_t start_now) {
    top.rst_n = 0;
    top.rg_enable = 0;
    top.au_init_done = 0;
    top.eval();
    top.rst_n = 1;
    top.eval();
    curs.clear();
    now = start_now;
    now_q = start_now;
    cur = start_now;

    // time steps of every size before the enable
    for (int i = 0; i < 600; i++) {
      if (i % 37 == 0) now = rng() % (kMaxTick + 1);
      cycle(false);
    }
    for (int i = 0; i < 40; i++) cycle(false);

    // The enable takes effect in the front end and the tick engine a cycle
    // after it is seen.
    top.rg_enable = 1;
    top.au_init_done = 1;
    cycle(false);
    curs.clear();
    curs.push_front(cur);

    // cur moves by up to a page every few cycles and never passes now
    for (int i = 0; i < 20000; i++) {
      if (i % 8 == 0 && cur < kMaxTick) {
        uint64_t step = rng() % 257;
        cur = step > kMaxTick - cur ? kMaxTick : cur + step;
      }
      if (i % 997 == 0) now = rng() % (kMaxTick + 1);
      cycle(true);
    }
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  bench.top.clk = 0;
  const uint64_t starts[] = {0, 1, (1ull << 50) / kNsPerTick, (1ull << 44) - 1,
                             kMaxTick - 100000, kMaxTick};
  for (uint64_t start : starts) bench.run(start);
  for (int i = 0; i < 6; i++) bench.run(bench.rng() % (kMaxTick + 1));
  bench.top.final();
  std::printf("reference: %llu passed, %llu failed\n",
              (unsigned long long)(bench.checked - bench.failed),
              (unsigned long long)bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
