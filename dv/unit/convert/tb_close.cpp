// Checks the CLOSE placement behind the tick conversion against the close
// rules computed in C++: T_c = ceil(c / 10^6), PAST_HORIZON when
// T_c - cur >= H, CLOSE_CLOSED for a closed bucket, late when T_c <= cur,
// and no RECOVERING in FAULT.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_close_top.h"
#include "verilated.h"

namespace {

typedef unsigned __int128 u128;
typedef __int128 s128;

const uint64_t kNsPerTick = 1000000;
const uint64_t kMaxNow = (1ull << 44) - 1;
const int kWheelBits = 26;
const s128 kHorizon = (s128)1 << kWheelBits;
const int kLatency = 8;
const int kSessions = 8;

const unsigned kErrNone = 0;
const unsigned kErrPastHorizon = 5;
const unsigned kErrCloseClosed = 11;
const unsigned kClassTime = 0;
const unsigned kClassDay = 1;

struct Case {
  uint64_t close_ns;
  uint64_t now;
  uint64_t cur;
  unsigned bucket;
  unsigned cls;
  unsigned open;
  bool recovering;
  bool snapshot;
};

struct Expect {
  unsigned code;
  uint32_t list;
  uint32_t key;
  unsigned cls;
};

Expect reference(const Case &c) {
  Expect e = {kErrNone, 0, 0, 0};
  u128 tick = c.close_ns / kNsPerTick + (c.close_ns % kNsPerTick != 0);
  bool late = tick <= c.cur;
  bool open = (c.open >> c.bucket) & 1;
  if (!late && (s128)(tick - c.cur) >= kHorizon) {
    e.code = kErrPastHorizon;
  } else if (!open) {
    e.code = kErrCloseClosed;
  } else {
    e.list = c.bucket;
    e.key = (uint32_t)(tick & ((1u << kWheelBits) - 1));
    e.cls = late ? kClassDay : kClassTime;
  }
  return e;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(0x434c4f53u);
  std::vector<Case> cases;

  // cur sits within three horizons below now, where the conversion is exact
  auto make = [&](uint64_t now, s128 cur_back, s128 close_offset) {
    s128 cur = (s128)now - cur_back;
    if (cur < 0) cur = 0;
    s128 close = (s128)now * kNsPerTick + close_offset;
    if (close < 0 || close > (s128)UINT64_MAX) return;
    Case c;
    c.close_ns = (uint64_t)close;
    c.now = now;
    c.cur = (uint64_t)cur;
    c.bucket = rng() % kSessions;
    c.cls = rng() % 4;
    c.open = (rng() % 4 == 0) ? (unsigned)(rng() & 0xFF) : 0xFF;
    c.recovering = rng() % 3 == 0;
    c.snapshot = rng() % 5 == 0;
    cases.push_back(c);
  };

  const std::vector<uint64_t> nows = {0, 1, 1000, 1ull << 26, 1ull << 32, kMaxNow / 2,
                                      kMaxNow - (1ull << 30)};
  const std::vector<s128> backs = {0, 1, 2, 255, 256, kHorizon - 1, kHorizon, 2 * kHorizon,
                                   3 * kHorizon - 1};
  const s128 deltas[] = {-1000001, -1000000, -999999, -1, 0, 1, 999999, 1000000, 1000001};
  for (uint64_t now : nows) {
    for (s128 back : backs) {
      // close ticks around cur, cur + 1 and the horizon edge seen from cur
      const s128 ticks[] = {-back - 1, -back, -back + 1, -back + 2, 0, 1,
                            -back + kHorizon - 1, -back + kHorizon, -back + kHorizon + 1};
      for (s128 k : ticks)
        for (s128 d : deltas) make(now, back, k * (s128)kNsPerTick + d);
      // close time 0 is always late
      make(now, back, -(s128)now * kNsPerTick);
    }
  }
  for (int i = 0; i < 300000; i++) {
    uint64_t now = rng() % (kMaxNow - (1ull << 30));
    s128 back = (s128)(rng() % (uint64_t)(3 * kHorizon));
    int bits = rng() % 50;
    s128 magnitude = bits == 0 ? 0 : (s128)(rng() & ((1ull << bits) - 1));
    make(now, back, (rng() & 1) ? magnitude : -magnitude);
  }

  Vtb_close_top top;
  top.clk = 0;
  top.rst_n = 0;
  top.in_valid = 0;
  top.eval();
  top.rst_n = 1;
  top.eval();

  std::deque<size_t> pending;
  std::deque<uint64_t> due_cycle;
  uint64_t passed = 0;
  uint64_t failed = 0;
  size_t next = 0;
  uint64_t cycle = 0;
  // The state inputs belong to the case leaving the conversion, so cases are
  // sent one at a time.
  while (next < cases.size() || !pending.empty()) {
    bool send = pending.empty() && next < cases.size();
    if (send) {
      const Case &c = cases[next];
      top.in_valid = 1;
      top.in_close_ns = c.close_ns;
      top.in_now = c.now;
      top.in_bucket = c.bucket;
      top.in_class = c.cls;
      pending.push_back(next);
      due_cycle.push_back(cycle + kLatency);
      next++;
    } else {
      top.in_valid = 0;
    }
    if (!pending.empty()) {
      const Case &c = cases[pending.front()];
      top.cur = c.cur;
      top.bucket_open = c.open;
      top.recovering = c.recovering;
      top.snapshot = c.snapshot;
    }
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
    cycle++;
    if (due_cycle.empty() || due_cycle.front() != cycle) continue;
    const Case &c = cases[pending.front()];
    top.cur = c.cur;
    top.bucket_open = c.open;
    top.recovering = c.recovering;
    top.snapshot = c.snapshot;
    top.eval();
    Expect e = reference(c);
    bool ok = top.out_valid && top.out_bucket == c.bucket && top.out_code == e.code;
    // A late close is due at once, so its key is not used.
    if (ok && e.code == kErrNone)
      ok = top.out_list == e.list && top.out_class == e.cls &&
           (e.cls == kClassDay || top.out_key == e.key);
    if (ok) {
      passed++;
    } else {
      if (failed < 10)
        std::printf("close %llu now %llu cur %llu bucket %u open %02x: code %u list %u key %u class %u, "
                    "expected code %u list %u key %u class %u\n",
                    (unsigned long long)c.close_ns, (unsigned long long)c.now,
                    (unsigned long long)c.cur, c.bucket, c.open, top.out_code, top.out_list,
                    top.out_key, top.out_class, e.code, e.list, e.key, e.cls);
      failed++;
    }
    pending.pop_front();
    due_cycle.pop_front();
  }
  top.final();
  std::printf("close: %llu passed, %llu failed\n", (unsigned long long)passed,
              (unsigned long long)failed);
  return failed == 0 && passed == cases.size() ? 0 : 1;
}
