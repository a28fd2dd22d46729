// Checks mg_tick_convert against ceil(expiry / 10^6) computed in C++, and
// the ELAPSED and PAST_HORIZON decisions that the front end takes from its
// output against cur computed from that tick.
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
// The last tick that a 64-bit time reaches, below 2^45 (TICK_W)
const uint64_t kMaxNow = UINT64_MAX / kNsPerTick;
const s128 kExactLimit = (s128)1 << 48;
const int kLatency = 8;
const int kTickBits = 45;
const uint64_t kTickMask = (1ull << kTickBits) - 1;
// horizons at full size and at four-slot levels
const int kHorizonBits[] = {26, 8};

// now is the reference tick that the converter is given. The front end
// gives it cur a few cycles late, so placed cases also carry the cur that
// placement compares with.
struct Case {
  uint64_t now;
  uint64_t expiry;
  bool placed;
  uint64_t cur;
};

struct Expect {
  uint32_t id;
  bool far_pos;
  bool far_neg;
  uint64_t tick;
  Case input;
};

enum Decision { kFiled, kElapsed, kPastHorizon };

Decision decide_exact(uint64_t tick, uint64_t cur, int horizon_bits) {
  if (tick <= cur) return kElapsed;
  if (tick - cur >= (1ull << horizon_bits)) return kPastHorizon;
  return kFiled;
}

// Same decision as mg_fe_place makes from the converter's outputs
Decision decide_placed(bool far_pos, bool far_neg, uint64_t tick, uint64_t cur,
                       int horizon_bits) {
  if (far_neg || (!far_pos && tick <= cur)) return kElapsed;
  if (far_pos || ((tick - cur) & kTickMask) >= (1ull << horizon_bits)) return kPastHorizon;
  return kFiled;
}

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
  cases.push_back(Case{now, (uint64_t)expiry, false, 0});
}

// Adds an expiry at cur + offset, converted from a reference tick lag ticks
// behind cur
void add_placed(std::vector<Case> &cases, uint64_t cur, s128 lag, s128 offset) {
  s128 now = (s128)cur - lag;
  s128 expiry = (s128)cur * kNsPerTick + offset;
  if (now < 0 || now > (s128)kMaxNow) return;
  if (expiry < 0 || expiry > (s128)UINT64_MAX) return;
  cases.push_back(Case{(uint64_t)now, (uint64_t)expiry, true, cur});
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

  // Placed expiries around cur, with the reference tick up to 2^16 ticks
  // behind cur or a little ahead of it. Offsets reach 2^49 ns and 2^50 ns
  // from cur, where now_tick lies after a time step of that size, and the
  // ends of the 64-bit range.
  std::vector<uint64_t> curs = {0, 1, 255, 256, 1ull << 26, (1ull << 50) / kNsPerTick,
                                ((1ull << 50) + (1ull << 49)) / kNsPerTick, kMaxNow / 2,
                                kMaxNow - 1, kMaxNow};
  for (int i = 0; i < 6; i++) curs.push_back(rng() % (kMaxNow + 1));
  const s128 lags[] = {0, 1, 9, 256, 1000, 1 << 16, -1, -9};
  std::vector<s128> placed_ticks = {0, 1, 2, 5, 6, 7, 127, 128, 255, 256, 257, 200000,
                                    horizon - 1, horizon, horizon + 1, limit_ticks - 2,
                                    limit_ticks - 1, limit_ticks, limit_ticks + 1,
                                    ((s128)1 << 49) / kNsPerTick,
                                    ((s128)1 << 50) / kNsPerTick, (s128)1 << 40};
  const s128 placed_deltas[] = {-1000000, -999999, -1, 0, 1, 999999, 1000000};
  for (uint64_t cur : curs) {
    for (s128 lag : lags) {
      for (s128 k : placed_ticks) {
        for (s128 d : placed_deltas) {
          add_placed(cases, cur, lag, k * (s128)kNsPerTick + d);
          add_placed(cases, cur, lag, -k * (s128)kNsPerTick + d);
        }
      }
      add_placed(cases, cur, lag, -(s128)cur * kNsPerTick);
      add_placed(cases, cur, lag, (s128)UINT64_MAX - (s128)cur * kNsPerTick);
    }
  }
  for (int i = 0; i < 500000; i++) {
    uint64_t cur = rng() % (kMaxNow + 1);
    s128 lag = (i & 1) ? (s128)(rng() % 600) - 300 : (s128)(rng() % (1u << 16));
    int bits = rng() % 65;
    s128 magnitude = bits == 0 ? 0 : (s128)(rng() & (~0ull >> (64 - bits)));
    add_placed(cases, cur, lag, (rng() & 1) ? magnitude : -magnitude);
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
    if (e.input.placed) {
      for (int horizon_bits : kHorizonBits) {
        Decision want = decide_exact(e.tick, e.input.cur, horizon_bits);
        Decision got = decide_placed(top.fe_conv_far_pos, top.fe_conv_far_neg,
                                     top.fe_conv_tick & kTickMask, e.input.cur, horizon_bits);
        if (got != want) {
          if (failed < 10) {
            std::printf("cur %llu reference %llu expiry %llu horizon 2^%d: decision %d, "
                        "expected %d\n",
                        (unsigned long long)e.input.cur, (unsigned long long)e.input.now,
                        (unsigned long long)e.input.expiry, horizon_bits, got, want);
          }
          ok = false;
        }
      }
    }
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
