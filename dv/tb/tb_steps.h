// Steps shared by the top-level tests
#pragma once

#include <cstdint>

#include "tb_env.h"

namespace tb {

// An expiry somewhere inside the given tick
inline uint64_t expiry_in(Env& env, uint64_t tick) {
  return (tick - 1) * mg::kNsPerTick + 1 + env.rng() % mg::kNsPerTick;
}

// The first tick that cur cannot have reached by the time an event sent now
// takes effect
inline uint64_t safe_tick(Env& env) { return env.model.cur_hi(env.committed_cycle()) + 1; }

inline void insert_time(Env& env, unsigned handle, uint64_t tick) {
  env.send(env.book.insert_time(handle, expiry_in(env, tick), env.cycle()));
}

inline uint32_t reply_word(const mg::Request& q, bool accept) {
  return q.tag | (accept ? MG_GTD_RSP_ACCEPT : 0u) | q.handle << 8 | q.gen << 24;
}

}  // namespace tb
