// Checks mg_tick_convert against ceil(expiry / 10^6) computed in C++.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "Vmg_tick_convert.h"
#include "verilated.h"

namespace {

typedef unsigned __int128 u128;
typedef __int128 s128;

const uint64_t kNsPerTick = 1000000;
// TICK_W is 44, so now_tick stays below 2^44 (year 2527 on the PTP epoch).
const uint64_t kMaxNow = (1ull << 44) - 1;
const s128 kExactLimit = (s128)1 << 48;
const int kLatency = 8;
const uint64_t kTickMask = (1ull << 44) - 1;

struct Case {
  uint64_t now;
  uint64_t expiry;
};

struct Expect {
  uint32_t id;
  bool far_pos;
  bool far_neg;
  uint64_t tick;
  Case input;
};

Expect reference(const Case &c, uint32_t id) {
  Expect e;
  e.id = id;
  e.input = c;
  s128 offset = (s128)c.expiry - (s128)c.now * kNsPerTick;
  s128 magnitude = offset > 0 ? offset + (kNsPerTick - 1) : -offset;
  bool far = magnitude >= kExactLimit;
  e.far_pos = far && offset > 0;
  e.far_neg = far && offset <= 0;
  e.tick = c.expiry / kNsPerTick + (c.expiry % kNsPerTick != 0);
  return e;
}

// Adds now + offset when the expiry stays inside 64 bits.
void add_case(std::vector<Case> &cases, uint64_t now, s128 offset) {
  s128 expiry = (s128)now * kNsPerTick + offset;
  if (expiry < 0 || expiry > (s128)UINT64_MAX) return;
  if (expiry > (s128)kMaxNow * kNsPerTick) return;
  cases.push_back(Case{now, (uint64_t)expiry});
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(0x4d475444u);
  std::vector<Case> cases;

  // reference points for now
  std::vector<uint64_t> nows = {0, 1, 2, 255, 256, 1ull << 26, 1ull << 32,
                                kMaxNow / 2, kMaxNow - 300000000, kMaxNow - 1, kMaxNow};
  for (int i = 0; i < 8; i++) nows.push_back(rng() % (kMaxNow + 1));

  // offsets near multiples of 10^6, at the horizon and at the exact limit
  const s128 horizon = (s128)1 << 26;
  const s128 limit_ticks = kExactLimit / kNsPerTick;
  std::vector<s128> ticks = {0, 1, 2, 3, 255, 256, 257, 1000, 1 << 14, 1 << 20,
                             horizon - 2, horizon - 1, horizon, horizon + 1,
                             horizon * 2, horizon * 4 - 1, limit_ticks - 1,
                             limit_ticks, limit_ticks + 1, limit_ticks + 2};
  const s128 deltas[] = {-1000001, -1000000, -999999, -999998, -500000, -2, -1,
                         0, 1, 2, 500000, 999998, 999999, 1000000, 1000001};
  for (uint64_t now : nows) {
    for (s128 k : ticks) {
      for (s128 d : deltas) {
        add_case(cases, now, k * (s128)kNsPerTick + d);
        add_case(cases, now, -k * (s128)kNsPerTick + d);
      }
    }
    for (s128 d = -3; d <= 3; d++) {
      add_case(cases, now, kExactLimit - (s128)(kNsPerTick - 1) + d);
      add_case(cases, now, -kExactLimit + d);
    }
  }

  // dense sweep of every nanosecond around the edge
  const uint64_t sweep_now = 123456789;
  for (s128 d = -2100000; d <= 2100000; d++) add_case(cases, sweep_now, d);

  // random offsets, log-uniform in magnitude up to 2^50
  for (int i = 0; i < 2000000; i++) {
    uint64_t now = (i & 1) ? rng() % (kMaxNow + 1) : rng() % (1ull << 40);
    int bits = rng() % 51;
    s128 magnitude = bits == 0 ? 0 : (s128)(rng() & ((1ull << bits) - 1));
    add_case(cases, now, (rng() & 1) ? magnitude : -magnitude);
  }

  Vmg_tick_convert top;
  top.clk = 0;
  top.rst_n = 0;
  top.fe_conv_valid_s0 = 0;
  top.eval();
  top.rst_n = 1;
  top.eval();

  std::deque<Expect> pending;
  std::deque<uint64_t> due_cycle;
  uint64_t passed = 0;
  uint64_t failed = 0;
  size_t next = 0;
  uint64_t cycle = 0;
  // Leave a one-cycle gap every few inputs so valid toggles too.
  while (next < cases.size() || !pending.empty()) {
    bool send = next < cases.size() && (cycle % 7) != 3;
    if (send) {
      const Case &c = cases[next];
      top.fe_conv_valid_s0 = 1;
      top.fe_conv_now_s0 = c.now;
      top.fe_conv_edge_s0 = c.now * kNsPerTick;
      top.fe_conv_expiry_s0 = c.expiry;
      top.fe_conv_payload_s0 = (uint32_t)next;
      pending.push_back(reference(c, (uint32_t)next));
      due_cycle.push_back(cycle + kLatency);
      next++;
    } else {
      top.fe_conv_valid_s0 = 0;
    }
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
    cycle++;

    bool expect_valid = !due_cycle.empty() && due_cycle.front() == cycle;
    if (top.fe_conv_valid != expect_valid) {
      if (failed < 10) std::printf("cycle %llu: valid %d, expected %d\n",
                                   (unsigned long long)cycle, top.fe_conv_valid, expect_valid);
      failed++;
      if (!expect_valid) continue;
    }
    if (!expect_valid) continue;
    Expect e = pending.front();
    pending.pop_front();
    due_cycle.pop_front();
    bool far = e.far_pos || e.far_neg;
    bool ok = top.fe_conv_payload == e.id && top.fe_conv_far_pos == e.far_pos &&
              top.fe_conv_far_neg == e.far_neg &&
              (far || (top.fe_conv_tick & kTickMask) == e.tick);
    if (ok) {
      passed++;
    } else {
      if (failed < 10) {
        std::printf("now %llu expiry %llu: tick %llu far %d/%d id %u, expected %llu far %d/%d id %u\n",
                    (unsigned long long)e.input.now, (unsigned long long)e.input.expiry,
                    (unsigned long long)top.fe_conv_tick, top.fe_conv_far_pos,
                    top.fe_conv_far_neg, top.fe_conv_payload, (unsigned long long)e.tick,
                    e.far_pos, e.far_neg, e.id);
      }
      failed++;
    }
  }
  top.final();
  std::printf("%llu passed, %llu failed\n", (unsigned long long)passed,
              (unsigned long long)failed);
  return failed == 0 ? 0 : 1;
}
