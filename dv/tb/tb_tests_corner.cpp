// Corner cases of the requirements

#include <cinttypes>
#include <vector>

#include "tb_root.h"
#include "tb_steps.h"
#include "tb_tests.h"

namespace tb {

namespace {

struct NodeView {
  bool linked;
  unsigned list;
  uint64_t key;
};

NodeView node_view(Env& env, unsigned handle) {
  const Layout& l = layout();
  uint64_t info = ram_read(env, Ram::kInfo, handle) & mask(l.info_w);
  return {field(info, l.state_lsb, l.state_w) == l.linked, unsigned(field(info, l.list_lsb, l.list_w)),
          field(info, l.key_lsb, l.key_w)};
}

}  // namespace

// AMENDs and CANCELs of orders in a level 3 slot while that slot cascades,
// many to level 0. The Verilator root shows when the cascade runs and when an
// AMEND reaches its node; the requests themselves are checked by the model.
void test_amend_l3_cascade(Env& env) {
  const Layout& l = layout();
  const uint64_t page = 1ull << l.page_shift, super = 1ull << l.super_shift, hyper = 1ull << l.hyper_shift;
  uint64_t boundary = (4 + env.rng() % 4) * hyper;
  // The tick engine checks out the level 3 slot of a hyperpage when cur
  // reaches this tick. The specification leaves that open, so we use the tick
  // only to place the early AMENDs and let the slot's own orders show when the
  // cascade runs.
  uint64_t checkout = boundary - super - page - 1;
  start_at(env, checkout - page + 5, 0);
  sync_cur(env, 0);

  // Fill the level 3 slot
  const unsigned count = 3000;
  std::vector<uint64_t> ticks(count);
  for (unsigned h = 0; h < count; ++h) {
    unsigned spread = h % 8;
    if (spread == 0)
      ticks[h] = boundary + env.rng() % page;
    else if (spread == 1)
      ticks[h] = boundary + 63 * super + env.rng() % super;
    else
      ticks[h] = boundary + env.rng() % hyper;
    insert_time_paced(env, h, ticks[h]);
  }
  env.wait_events_sent();
  env.run(200);
  unsigned slot_list = list_of(env, 0);
  for (unsigned h = 1; h < count; ++h)
    if (list_of(env, h) != slot_list)
      throw Fail(format("h=%u of tick %" PRIu64 " in list %u, h=0 in list %u", h, ticks[h], list_of(env, h),
                        slot_list));

  Traffic traffic;
  traffic.attach(env);
  step_to(env, checkout - 8);
  env.set_time_rate(10000);

  struct Action {
    unsigned handle;
    bool cancel;
    bool ahead;
    uint64_t tick;
    uint64_t landed;
  };
  std::vector<Action> actions;
  std::vector<bool> used(count, false);

  // Every third order is left alone and marks the progress of the cascade
  std::vector<unsigned> markers;
  for (unsigned h = 0; h < count; h += 3) {
    markers.push_back(h);
    used[h] = true;
  }
  const size_t marker_count = markers.size();
  for (unsigned h : markers)
    if (node_view(env, h).list != slot_list)
      throw Fail(format("h=%u left list %u before tick %" PRIu64 ", ahead of the watch", h, slot_list, checkout - 8));

  // Ten events a burst, alternately on orders still in the slot and on
  // orders the cascade has moved
  auto pick = [&](bool ahead) -> int {
    unsigned from = unsigned(env.rng() % count);
    for (unsigned k = 0; k < count; ++k) {
      unsigned h = (from + k) % count;
      if (used[h]) continue;
      NodeView v = node_view(env, h);
      if (v.linked && (v.list == slot_list) == ahead) {
        used[h] = true;
        return int(h);
      }
    }
    return -1;
  };
  auto burst = [&]() {
    for (unsigned k = 0; k < 10; ++k) {
      bool ahead = k % 2 == 0;
      int h = pick(ahead);
      if (h < 0) {
        ahead = !ahead;
        h = pick(ahead);
      }
      if (h < 0) return;
      Action a{unsigned(h), false, ahead, 0, 0};
      unsigned kind = unsigned(env.rng() % 10);
      if (kind < 5)
        a.tick = safe_tick(env) + 3 + env.rng() % 60;
      else if (kind == 5)
        a.tick = boundary + env.rng() % hyper;
      else if (kind == 6)
        a.tick = boundary + 63 * super + env.rng() % super;
      else if (kind == 7)
        a.tick = boundary + hyper + env.rng() % (2 * page);
      else if (kind == 8)
        a.tick = checkout + 1 + page + env.rng() % super;
      else
        a.cancel = true;
      env.send(a.cancel ? env.book.cancel(a.handle, env.rng() % 2, env.cycle())
                        : env.book.amend(a.handle, far_time(env, a.tick)));
      actions.push_back(a);
    }
  };
  auto note_landed = [&]() {
    for (auto& a : actions) {
      if (a.cancel || a.landed) continue;
      NodeView v = node_view(env, a.handle);
      if (v.linked && v.key == (a.tick & mask(l.key_w))) a.landed = env.cycle();
    }
  };

  // Bursts before the checkout edge, then by cascade progress
  const std::vector<uint64_t> before = {40 + env.rng() % 40, 15 + env.rng() % 20, env.rng() % 12};
  const std::vector<double> marks = {0.0, 0.02, 0.1, 0.3, 0.5, 0.7, 0.85, 0.95, 0.99};
  uint64_t edge = mg::kNever, first = 0, last = 0;
  size_t lead = 0, mark = 0;
  const uint64_t limit = env.cycle() + 60000;
  while (!last) {
    if (env.cycle() >= limit) throw Fail(format("list %u did not empty within 60,000 cycles", slot_list));
    if (edge == mg::kNever) edge = env.model.timeline().crossing(checkout);
    while (edge != mg::kNever && lead < before.size() && env.cycle() + before[lead] >= edge) {
      burst();
      ++lead;
    }
    for (size_t i = 0; i < markers.size();) {
      if (node_view(env, markers[i]).list != slot_list) {
        markers[i] = markers.back();
        markers.pop_back();
      } else {
        ++i;
      }
    }
    size_t moved = marker_count - markers.size();
    if (moved && !first) first = env.cycle();
    while (first && mark < marks.size() && moved > marks[mark] * marker_count) {
      burst();
      ++mark;
    }
    if (markers.empty()) {
      last = env.cycle();
      burst();
    }
    note_landed();
    env.step();
  }
  for (uint64_t k = 0; k < 200; ++k) {
    note_landed();
    env.step();
  }

  unsigned amends = 0, during = 0, ahead = 0, early = 0;
  for (const auto& a : actions) {
    if (a.cancel) continue;
    ++amends;
    if (!a.landed) throw Fail(format("the AMEND of h=%u to tick %" PRIu64 " never reached its node", a.handle, a.tick));
    if (a.landed < first) ++early;
    if (a.landed >= first && a.landed <= last) {
      ++during;
      ahead += a.ahead;
    }
  }
  env.info(format("list %u of hyperpage %" PRIu64 ": checkout tick edge at cycle %" PRIu64
                  ", first marker moved at %" PRIu64 ", last at %" PRIu64,
                  slot_list, boundary / hyper, edge, first, last));
  env.info(format("%zu events, %u AMENDs, %u landed before the cascade, %u during it (%u on orders still in the slot)",
                  actions.size(), amends, early, during, ahead));
  if (!during) throw Fail("no AMEND reached its node while the cascade ran");

  // Past every old and new tick
  step_to(env, boundary + 2 * page);
  step_to(env, boundary + hyper / 2);
  step_to(env, boundary + hyper + 2 * page + 2);
  env.final_checks();

  std::vector<uint64_t> expected(ticks);
  std::vector<bool> cancelled(count, false);
  for (const auto& a : actions) {
    if (a.cancel)
      cancelled[a.handle] = true;
    else
      expected[a.handle] = a.tick;
  }
  for (unsigned h = 0; h < count; ++h) {
    size_t seen = traffic.count(h);
    if (cancelled[h] ? seen != 0 : seen != 1)
      throw Fail(format("h=%u requested %zu times%s", h, seen, cancelled[h] ? " after its CANCEL" : ""));
    if (!cancelled[h] && traffic.requests[h][0].second.key != uint32_t(expected[h]))
      throw Fail(format("h=%u requested with key %u, its tick is %" PRIu64, h, traffic.requests[h][0].second.key,
                        expected[h]));
  }
  detach(env);
}

}  // namespace tb
