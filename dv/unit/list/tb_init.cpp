// INIT_DONE against now_tick: after reset at a time far from zero, now_tick
// must equal floor(time_ns / 10^6) before initialization completes.
#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vtb_init_top.h"
#include "verilated.h"

static const uint64_t kTickLimit = (uint64_t(1) << 45) - 1;

static uint64_t expected_tick(uint64_t time_ns) {
  uint64_t tick = time_ns / 1000000;
  return tick > kTickLimit ? kTickLimit : tick;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_init_top>(context.get());
  const uint64_t times[] = {0,
                            999999,
                            1000000,
                            123456789,
                            uint64_t(1765000000) * 1000000000 + 123456789,
                            uint64_t(1) << 52,
                            ~uint64_t(0),
                            uint64_t(67108864) * 1000000 - 1};
  int passed = 0, failed = 0;
  for (uint64_t time_ns : times) {
    top->time_ns = time_ns;
    top->rst_n = 0;
    for (int i = 0; i < 4; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
    int done_at = -1;
    bool ready_early = false;
    uint64_t seen = 0;
    for (int cycle = 0; cycle < 200000 && done_at < 0; cycle++) {
      top->clk = 0;
      top->eval();
      if (top->s_evt_tready && !top->init_done) ready_early = true;
      if (top->init_done) {
        done_at = cycle;
        seen = top->now_tick;
      }
      top->clk = 1;
      top->eval();
    }
    uint64_t want = expected_tick(time_ns);
    bool ok = done_at >= 0 && seen == want && !ready_early;
    std::printf("%s init_time_%llu: INIT_DONE after %d cycles, now_tick %llu, expected %llu\n", ok ? "PASS" : "FAIL",
                (unsigned long long)time_ns, done_at, (unsigned long long)seen, (unsigned long long)want);
    if (ready_early) std::printf("  s_evt_tready rose before INIT_DONE\n");
    (ok ? passed : failed)++;
  }
  top->final();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
