// Rejected events, error precedence and event fields

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// The newest event must have been rejected with the given code
void expect_rejected(Env& env, unsigned code, const std::string& what) {
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.possible != mg::kRejected || r.code != code)
    throw Fail(format("%s: the model does not reject ev#%" PRIu64 " %s with %s", what.c_str(), r.index,
                      r.event.text().c_str(), mg::error_name(code)));
}

// A live INSERT on h in the class the round asks for, built without the book
Event live_insert(Env& env, unsigned kind, unsigned h, unsigned gen) {
  if (kind == 1) return Event::day_order(mg::kInsert, h, gen, 3);
  if (kind == 2) return Event::gtd_order(mg::kInsert, h, gen, (env.model.date() + 1) & 0xFFFF);
  return Event::time_order(mg::kInsert, h, gen, expiry_in(env, safe_tick(env) + 3000));
}

const char* kind_name(unsigned kind) { return kind == 1 ? "DAY" : kind == 2 ? "GTD" : "TIME"; }

}  // namespace

// An AMEND moves h to a tick that comes due while its first request is out,
// so the refiled order is taken off its list and its second request waits
// for the first reply. The book then sends an INSERT on h that the block
// must refuse with HANDLE_LIVE, and later answers the first request. Time
// stands still from the pop on and the block stays quiet for well over 64
// cycles before the reply, so the model demands the second request after an
// accept, and after a stale-reject the refiled order stays filed and must be
// requested all the same.
void test_refused_insert_second_request(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 6, false};
  Traffic traffic;
  traffic.attach(env);

  struct Round {
    unsigned kind;
    bool accept;
    unsigned same_gen;
  };
  std::vector<Round> rounds = {{0, true, 0}, {1, true, 1}, {2, true, 0}, {0, false, 0}, {1, false, 1}};
  std::rotate(rounds.begin(), rounds.begin() + env.options.seed % rounds.size(), rounds.end());

  unsigned handle = 3000 + unsigned(env.rng() % 1000);
  for (const Round& round : rounds) {
    unsigned h = handle++;
    std::string name = format("h=%u, refused %s INSERT, first reply %s", h, kind_name(round.kind),
                              round.accept ? "accept" : "stale-reject");

    // First request out and held
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return traffic.count(h) == 1; }, 40000, name + ": the first request");
    mg::Request first = traffic.requests[h][0].second;

    // Refile to a tick that comes due, then stop time
    uint64_t moved = safe_tick(env) + 2 + env.rng() % 4;
    env.send(env.book.amend(h, far_time(env, moved)));
    env.wait_events_sent();
    run_to_tick(env, moved + 1);
    uint64_t rate = freeze_time(env);
    env.run(200);
    if (traffic.count(h) != 1) throw Fail(name + ": the refiled order was requested before the first reply");

    // The refused INSERT
    unsigned gen = round.same_gen ? first.gen : (first.gen + 1 + env.rng() % 254) & 0xFF;
    env.send(live_insert(env, round.kind, h, gen));
    env.wait_events_sent();
    uint64_t insert_at = env.model.record(env.model.events_seen() - 1).cycle;
    expect_rejected(env, mg::kErrHandleLive, name);
    env.run(150);
    env.drain_errlog();
    env.run(100);
    if (traffic.count(h) != 1) throw Fail(name + ": a request for h before the first reply");

    // First reply, 64 quiet cycles or more after the INSERT
    if (round.accept) env.book.remove(h, env.cycle());
    uint64_t reply_at = env.cycle() + 1;
    env.inject_reply(reply_word(first, round.accept), 1);
    bool seen = false;
    try {
      env.wait_until([&] { return traffic.count(h) == 2 && traffic.replies[h].size() == 2; }, 4000, "");
      seen = true;
    } catch (const Fail&) {
    }
    if (!seen) {
      env.info(format("%s: INSERT taken at cycle %" PRIu64 ", reply at %" PRIu64 ", no second request by %" PRIu64,
                      name.c_str(), insert_at, reply_at, env.cycle()));
      // The model reports the missing request when it demands one
      env.final_checks();
      throw Fail(name + ": no second request, and the model does not demand one");
    }
    const mg::Request& second = traffic.requests[h][1].second;
    bool reply_accept = traffic.replies[h][1].second & MG_GTD_RSP_ACCEPT;
    if (second.gen != first.gen || second.cls != mg::kTime || second.key != uint32_t(moved) ||
        reply_accept == round.accept)
      throw Fail(format("%s: second request g=%u class=%u key=%u answered with %s, expected g=%u TIME key=%" PRIu64,
                        name.c_str(), second.gen, second.cls, second.key, reply_accept ? "accept" : "stale-reject",
                        first.gen, moved));
    env.info(format("%s: second request %" PRIu64 " cycles after the first reply", name.c_str(),
                    traffic.requests[h][1].first - reply_at));

    env.run(300);
    env.drain_errlog();
    if (traffic.count(h) != 2) throw Fail(format("%s: %zu requests for h", name.c_str(), traffic.count(h)));
    env.check_counters();
    env.set_time_rate(rate);
  }
  detach(env);
  env.final_checks();
}

}  // namespace tb
