// Directed tests from the request-protocol model's counterexamples

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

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

BookOrder time_order(Env& env, uint64_t tick) {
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
};

// The reuse must take effect, and the new order must be requested once.
void expect_reuse_filed(Env& env, Watch& watch, const Event& reuse, size_t before, const char* what) {
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.possible != mg::kEffect) throw Fail(format("%s: model does not file the INSERT that reuses h=%u", what, reuse.handle()));
  env.drain_errlog();
  run_to_tick(env, mg::tick_of_expiry(reuse.expiry()) + 2);
  env.run(400);
  env.drain_errlog();
  size_t seen = 0;
  for (size_t k = before; k < watch.requests.size(); ++k)
    if (watch.requests[k].second.gen == reuse.gen()) ++seen;
  if (seen != 1)
    throw Fail(format("%s: h=%u g=%u requested %zu times, expected once", what, reuse.handle(), reuse.gen(), seen));
}

}  // namespace

// Counterexample: the book amends an order whose request is on its way,
// accepts the request and reuses the handle at once. The relinked order
// waits for the emitter's UNLINK, and the INSERT must not meet it.
void test_model_reuse_before_unlink(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  unsigned handle = 3000;
  for (unsigned lag : {0u, 1u, 2u, 4u, 8u}) {
    unsigned h = handle++;
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request for h=%u", h));
    mg::Request first = watch.requests[0].second;

    // AMEND to a far tick, applied while the request is out
    env.send(env.book.amend(h, time_order(env, safe_tick(env) + 3000)));
    env.wait_events_sent();
    env.run(150);
    if (!watch.replies.empty()) throw Fail(format("h=%u answered before the test's accept", h));

    // Accept, then the INSERT that reuses the handle with its last beat lag
    // cycles after the accept's handshake
    env.book.remove(h, env.cycle());
    env.inject_reply(reply_word(first, true), 0);
    env.wait_until([&] { return !watch.replies.empty(); }, 100, format("the accept of h=%u", h));
    uint64_t accepted = watch.replies[0].first;
    if (accepted + lag > env.cycle() + 2) env.run(accepted + lag - env.cycle() - 2);
    Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 30), env.cycle());
    env.send(reuse);
    env.wait_events_sent();
    size_t before = watch.requests.size();
    expect_reuse_filed(env, watch, reuse, before, format("lag %u", lag).c_str());
  }

  // Again while a forward step drains 80 one-order lists, which keeps the
  // drain sequencer busy and the UNLINK waiting
  unsigned h = handle++;
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request for h=%u", h));
  mg::Request first = watch.requests[0].second;
  env.send(env.book.amend(h, time_order(env, safe_tick(env) + 3000)));
  uint64_t base = safe_tick(env) + 20;
  for (unsigned k = 0; k < 80; ++k) insert_time(env, 3300 + k, base + k);
  env.wait_events_sent();
  env.run(150);
  uint64_t sent = env.requests_sent;
  uint64_t at = env.jump_time((base + 90) * kNsPerTick + 1);
  env.wait_until([&] { return env.cycle() >= at && env.requests_sent >= sent + 5; }, 20000,
                 "the drains after the step");
  env.book.remove(h, env.cycle());
  env.inject_reply(reply_word(first, true), 0);
  env.wait_until([&] { return !watch.replies.empty(); }, 100, format("the accept of h=%u", h));
  Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 30), env.cycle());
  env.send(reuse);
  env.wait_events_sent();
  expect_reuse_filed(env, watch, reuse, watch.requests.size(), "busy drain");

  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

// Counterexample: an AMEND moves an order whose request is out to a tick
// that falls due before the accept. The relinked order is popped again and
// its second request waits for the first tag. The book accepts the first
// request and reuses the handle at once, so the second request is
// stale-rejected behind the reuse's INSERT.
void test_model_reuse_in_repop(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  unsigned handle = 3100;
  for (unsigned lag : {0u, 3u, 20u}) {
    unsigned h = handle++;
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request for h=%u", h));
    mg::Request first = watch.requests[0].second;

    // The new tick comes due while the first request is unanswered
    uint64_t moved = safe_tick(env) + 1;
    env.send(env.book.amend(h, time_order(env, moved)));
    env.wait_events_sent();
    run_to_tick(env, moved + 1);
    env.run(200);
    env.read_cur_tick();
    if (!watch.replies.empty() || watch.requests.size() != 1)
      throw Fail(format("h=%u: %zu requests and %zu replies before the accept", h, watch.requests.size(),
                        watch.replies.size()));

    env.book.remove(h, env.cycle());
    env.inject_reply(reply_word(first, true), 0);
    env.wait_until([&] { return !watch.replies.empty(); }, 100, format("the accept of h=%u", h));
    uint64_t accepted = watch.replies[0].first;
    if (accepted + lag > env.cycle() + 2) env.run(accepted + lag - env.cycle() - 2);
    Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 30), env.cycle());
    env.send(reuse);
    env.wait_events_sent();
    expect_reuse_filed(env, watch, reuse, 0, format("lag %u", lag).c_str());

    // The second request of the old order leaves and is stale-rejected
    unsigned old = 0;
    for (const auto& q : watch.requests)
      if (q.second.gen == first.gen) ++old;
    if (old != 2) throw Fail(format("h=%u g=%u: %u requests, the relinked order must be requested again", h, first.gen, old));
  }
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

}  // namespace tb
