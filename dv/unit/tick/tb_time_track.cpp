// Time tracker unit test
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vmg_time_track.h"
#include "verilated.h"

namespace {

constexpr uint64_t kNsPerTick = 1000000;
constexpr int kTickBits = 45;
constexpr unsigned __int128 kTickLimitNs =
    (static_cast<unsigned __int128>(1) << kTickBits) * kNsPerTick - 1;
constexpr uint64_t kTimeLimit =
    kTickLimitNs > ~uint64_t{0} ? ~uint64_t{0} : static_cast<uint64_t>(kTickLimitNs);
constexpr uint64_t kHorizonTicks = uint64_t{1} << 26;
constexpr int kHorizonLimit = 64;
constexpr int kAnyLimit = 1024;
constexpr int kEdgeLimit = 3;
constexpr int kResetLimit = 1 << 16;
constexpr int kStableCycles = 8;

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmg_time_track> top;
  uint64_t cycle = 0;

  Bench() : context(new VerilatedContext), top(new Vmg_time_track(context.get())) {
    top->clk = 0;
    top->rst_n = 0;
    top->time_ns = 0;
    top->eval();
    top->rst_n = 1;
    top->eval();
  }

  void step() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;
  }
};

uint64_t expected_tick(uint64_t time_ns) {
  uint64_t clamped = time_ns > kTimeLimit ? kTimeLimit : time_ns;
  return clamped / kNsPerTick;
}

bool settled(const Bench& bench, uint64_t tick) {
  return bench.top->te_now_tick == tick && bench.top->te_edge_ns == tick * kNsPerTick;
}

// Apply a time and count the edges until the outputs are right, then check
// that they stay right.
int converge(Bench& bench, uint64_t time_ns, int limit, bool& stable) {
  uint64_t tick = expected_tick(time_ns);
  bench.top->time_ns = time_ns;
  int cycles = 0;
  while (!settled(bench, tick) && cycles <= limit) {
    bench.step();
    cycles++;
    if (bench.top->te_edge_ns != bench.top->te_now_tick * kNsPerTick) {
      stable = false;
    }
  }
  for (int extra = 0; extra < kStableCycles; extra++) {
    bench.step();
    if (!settled(bench, tick)) {
      stable = false;
    }
  }
  return cycles;
}

uint64_t random_magnitude(std::mt19937_64& rng) {
  int bits = static_cast<int>(rng() % 65);
  if (bits == 0) {
    return 0;
  }
  uint64_t value = rng();
  if (bits < 64) {
    value &= (uint64_t{1} << bits) - 1;
    value |= uint64_t{1} << (bits - 1);
  }
  return value;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int trials = 20000;
  for (int arg = 1; arg < argc; arg++) {
    if (sscanf(argv[arg], "+seed=%lu", &seed) == 1) {
      continue;
    }
    if (sscanf(argv[arg], "+trials=%d", &trials) == 1) {
      continue;
    }
  }
  std::mt19937_64 rng(seed);
  Bench bench;
  int passed = 0;
  int failed = 0;
  int worst_horizon = 0;
  int worst_any = 0;
  int worst_edge = 0;
  auto report = [&](bool ok, const char* what, uint64_t from, uint64_t to, int cycles) {
    if (ok) {
      passed++;
    } else {
      failed++;
      if (failed <= 20) {
        printf("FAIL %s: %lu -> %lu ns took %d cycles, tick %lu edge %lu\n", what,
               static_cast<unsigned long>(from), static_cast<unsigned long>(to), cycles,
               static_cast<unsigned long>(bench.top->te_now_tick),
               static_cast<unsigned long>(bench.top->te_edge_ns));
      }
    }
  };

  // From reset
  {
    uint64_t time_ns = uint64_t{1765000000} * 1000000000 + 123456789;
    bool stable = true;
    int cycles = converge(bench, time_ns, kResetLimit, stable);
    printf("reset convergence to %lu ns: %d cycles\n", static_cast<unsigned long>(time_ns),
           cycles);
    report(stable && cycles <= kAnyLimit, "reset", 0, time_ns, cycles);
  }

  // Normal edges
  for (int edge = 0; edge < 200; edge++) {
    uint64_t tick = bench.top->te_now_tick;
    uint64_t before = (tick + 1) * kNsPerTick - 1 - (rng() % 1000);
    bool stable = true;
    converge(bench, before, kAnyLimit, stable);
    uint64_t after = (tick + 1) * kNsPerTick + (rng() % 1000);
    int cycles = converge(bench, after, kAnyLimit, stable);
    if (cycles > worst_edge) {
      worst_edge = cycles;
    }
    report(stable && cycles <= kEdgeLimit, "edge", before, after, cycles);
  }

  // Random steps of every size in both directions
  for (int trial = 0; trial < trials; trial++) {
    uint64_t from = bench.top->time_ns;
    uint64_t magnitude = random_magnitude(rng);
    uint64_t to;
    bool down = (rng() & 1) != 0;
    if (down) {
      to = magnitude > from ? 0 : from - magnitude;
    } else {
      to = magnitude > ~from ? ~uint64_t{0} : from + magnitude;
    }
    if (rng() % 16 == 0) {
      to = rng();
    }
    uint64_t tick_from = bench.top->te_now_tick;
    uint64_t tick_to = expected_tick(to);
    uint64_t distance = tick_to > tick_from ? tick_to - tick_from : tick_from - tick_to;
    bool within_horizon = distance <= kHorizonTicks;
    bool stable = true;
    int cycles = converge(bench, to, kAnyLimit, stable);
    if (within_horizon) {
      if (cycles > worst_horizon) {
        worst_horizon = cycles;
      }
      report(stable && cycles <= kHorizonLimit, "horizon step", from, to, cycles);
    } else {
      if (cycles > worst_any) {
        worst_any = cycles;
      }
      report(stable && cycles <= kAnyLimit, "large step", from, to, cycles);
    }
  }

  // Time moving every cycle
  {
    bool ok = true;
    uint64_t time_ns = rng() >> 2;
    bool settled_start = true;
    converge(bench, time_ns, kAnyLimit, settled_start);
    ok = settled_start;
    for (int cycle = 0; cycle < 200000; cycle++) {
      time_ns += (rng() % 4 == 0) ? (rng() % 3000000) : 2;
      bench.top->time_ns = time_ns;
      bench.step();
      if (bench.top->te_edge_ns != bench.top->te_now_tick * kNsPerTick ||
          bench.top->te_edge_ns > time_ns) {
        if (ok) {
          printf("moving time cycle %d: time %lu tick %lu edge %lu\n", cycle,
                 static_cast<unsigned long>(time_ns),
                 static_cast<unsigned long>(bench.top->te_now_tick),
                 static_cast<unsigned long>(bench.top->te_edge_ns));
        }
        ok = false;
      }
    }
    bool stable = true;
    int cycles = converge(bench, time_ns, kAnyLimit, stable);
    report(ok && stable && cycles <= kHorizonLimit, "moving time", 0, time_ns, cycles);
  }

  printf("worst convergence: 1 ms edge %d, step up to 2^26 ticks %d, larger step %d cycles\n",
         worst_edge, worst_horizon, worst_any);
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
