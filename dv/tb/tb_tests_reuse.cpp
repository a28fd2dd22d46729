// Handle reuse while the UNLINK of an accepted refiled order still waits
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;

namespace tb {

namespace {

// helpers

void start(Env& env, uint64_t ns_per_cycle) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  env.enable();
}

void run_to_tick(Env& env, uint64_t tick) {
  env.wait_until([&] { return env.now_tick() >= tick; }, 4000000, format("time to reach tick %" PRIu64, tick));
}

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

struct Watch {
  unsigned handle = 0;
  std::vector<std::pair<uint64_t, mg::Request>> requests;
  std::vector<std::pair<uint64_t, uint32_t>> replies;

  void attach(Env& env) {
    env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) {
      if (q.handle == handle) requests.push_back({cycle, q});
    };
    env.on_reply = [this](uint64_t cycle, uint32_t data) {
      if (((data >> 8) & 0xFFFF) == handle) replies.push_back({cycle, data});
    };
  }
  void follow(unsigned h) {
    handle = h;
    requests.clear();
    replies.clear();
  }
  size_t count(unsigned gen) const {
    size_t seen = 0;
    for (const auto& q : requests)
      if (q.second.gen == gen) ++seen;
    return seen;
  }
};

enum class Then { kNothing, kCancel, kAmend };

const char* then_name(Then then) {
  switch (then) {
    case Then::kCancel: return "CANCEL";
    case Then::kAmend: return "AMEND";
    default: return "nothing";
  }
}

}  // namespace

// The book accepts the first request of an amended order while its refiled
// copy is linked under a far tick, and reuses the handle lead cycles later.
// A due list of 64 orders is drained while 32 AMENDs arrive at the full
// event rate, so the front end loses slots to the POPs and its queue climbs
// past the urgent level. From there it takes every slot, and 16 more AMENDs
// behind the INSERT keep it there, so the UNLINK of the refiled copy waits
// until the INSERT has taken effect. A TICK grant would leave its next slot
// to the background, and time runs slowly enough that no tick edge falls
// inside the stream. The model files the INSERT, and a CANCEL or AMEND of
// the new order right behind it applies to the new order.
void test_reuse_ahead_of_unlink(Env& env) {
  start(env, 1000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);

  const unsigned ahead = 32, behind = 16;
  std::vector<unsigned> fillers;
  for (unsigned f = 2000; f < 2000 + ahead + behind; ++f) {
    insert_time(env, f, safe_tick(env) + 4000 + env.rng() % 1000);
    fillers.push_back(f);
  }
  env.wait_events_sent();

  unsigned h = 6000, drained = 10000;
  for (Then then : {Then::kNothing, Then::kCancel, Then::kAmend}) {
    for (unsigned lead : {0u, 6u, 16u}) {
      ++h;
      watch.follow(h);
      env.book.hold(h);
      insert_time(env, h, safe_tick(env) + 2);
      env.wait_events_sent();
      env.set_grant(Grant::kOff);
      env.wait_until([&] { return env.request_waiting(); }, 20000, format("the first request of h=%u", h));
      env.send(env.book.amend(h, far_time(env, safe_tick(env) + 3000)));
      env.wait_events_sent();
      env.run(20);
      env.set_grant(Grant::kAlways);
      env.wait_until([&] { return watch.requests.size() == 1; }, 2000, format("the first request of h=%u", h));
      mg::Request first = watch.requests[0].second;

      // The drain starts at the edge of its tick, and the k-th event of the
      // stream has its last beat at begin + 2k
      uint64_t due = safe_tick(env) + 2;
      for (unsigned k = 0; k < 64; ++k) insert_time(env, drained++, due);
      env.wait_events_sent();
      run_to_tick(env, due);
      env.run(40);
      uint64_t begin = env.cycle();
      uint64_t reuse_last = begin + 2 * (ahead + 1);
      uint64_t accepted = reuse_last - lead;
      for (unsigned k = 0; k < ahead; ++k)
        env.send(env.book.amend(fillers[k], far_time(env, safe_tick(env) + 4000 + env.rng() % 1000)));
      env.book.remove(h, accepted);
      uint64_t reuse_tick = safe_tick(env) + 20;
      Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), accepted);
      env.send(reuse);
      uint64_t moved_tick = reuse_tick + 10;
      if (then == Then::kCancel) env.send(env.book.cancel(h, false, reuse_last));
      if (then == Then::kAmend) env.send(env.book.amend(h, far_time(env, moved_tick)));
      for (unsigned k = ahead; k < ahead + behind; ++k)
        env.send(env.book.amend(fillers[k], far_time(env, safe_tick(env) + 4000 + env.rng() % 1000)));
      env.inject_reply(reply_word(first, true), accepted - env.cycle());
      env.wait_events_sent();

      const char* what = then_name(then);
      if (watch.replies.size() != 1 || watch.replies[0].first != accepted)
        throw Fail(format("h=%u: accept not taken at cycle %" PRIu64, h, accepted));
      size_t reuse_index = env.model.events_seen() - behind - (then == Then::kNothing ? 1 : 2);
      const mg::EventRecord& r = env.model.record(reuse_index);
      if (r.cycle != reuse_last)
        throw Fail(format("h=%u: INSERT's last beat at cycle %" PRIu64 ", the test placed it at %" PRIu64, h, r.cycle,
                          reuse_last));
      if (r.possible != mg::kEffect)
        throw Fail(format("h=%u lead %u: the model does not file the INSERT that reuses the handle", h, lead));
      if (then != Then::kNothing && env.model.record(reuse_index + 1).possible != mg::kEffect)
        throw Fail(format("h=%u lead %u: the model does not apply the %s of the new order", h, lead, what));
      env.run(300);
      env.drain_errlog();
      env.check_counters();

      run_to_tick(env, (then == Then::kAmend ? moved_tick : reuse_tick) + 2);
      env.run(300);
      size_t expected = then == Then::kCancel ? 0 : 1;
      if (watch.count(reuse.gen()) != expected)
        throw Fail(format("h=%u g=%u lead %u, then %s: requested %zu times, expected %zu", h, reuse.gen(), lead, what,
                          watch.count(reuse.gen()), expected));
      if (expected && watch.requests.back().second.key != uint32_t(then == Then::kAmend ? moved_tick : reuse_tick))
        throw Fail(format("h=%u g=%u: request key %u", h, reuse.gen(), watch.requests.back().second.key));
      if (watch.count(first.gen) != 1)
        throw Fail(format("h=%u g=%u: the accepted order was requested %zu times", h, first.gen, watch.count(first.gen)));
      env.drain_errlog();
    }
  }
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

}  // namespace tb
