// Steps shared by the top-level tests
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace tb {

constexpr uint64_t kHorizon = 1ull << 26;

// Orders and events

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

// The same for a long run of inserts, which lets the queue drain now and then
void insert_time_paced(Env& env, unsigned handle, uint64_t tick);

inline uint32_t reply_word(const mg::Request& q, bool accept) {
  return q.tag | (accept ? MG_GTD_RSP_ACCEPT : 0u) | q.handle << 8 | q.gen << 24;
}

// A TIME order for the book to amend to
BookOrder far_time(Env& env, uint64_t tick);

// TIME orders 20,000 to 21,000 ticks ahead, one of which takes a double-bit error
void far_orders(Env& env, unsigned first, unsigned count);

// TIME orders 5,000 to 7,000 ticks ahead, for AMENDs that fill the event
// stream without taking part in the test
std::vector<unsigned> far_fillers(Env& env, unsigned first, unsigned count);

// AMENDs of far fillers ahead of the events under test, from an idle queue
// with a gap of two cycles, so the last beat of the last event is taken
// 2 * n cycles after the call for n events in all. Returns that cycle.
uint64_t queue_behind(Env& env, const std::vector<unsigned>& fillers, const std::vector<mg::Event>& events);

// The newest event, which must have had its last beat taken where the test placed it
const mg::EventRecord& last_record(Env& env, uint64_t expected, const char* what);

TrafficMix order_mix();

// Book traffic for the given cycles, with the error log drained every 500
// cycles so that its 16 entries never overflow
void run_mix(Env& env, uint64_t cycles, const std::function<void(uint64_t)>& each_chunk = nullptr);

// Start and time

void start(Env& env, uint64_t ns_per_cycle, unsigned date = 0);

// Slow time, events back to back and replies two cycles after their
// request, for tests that place events and replies to the cycle
void start_exact(Env& env);

// Time stands still through initialization so cur starts at the given tick
void start_at(Env& env, uint64_t tick, uint64_t ns_per_cycle, unsigned date = 0);

void run_to_tick(Env& env, uint64_t tick, uint64_t limit = 4000000);

// Lets every waiting CLOSE reach its close tick, with the grant high
void reach_close_ticks(Env& env);

// Runs lead cycles, then polls STATUS every 32 cycles until CATCHING_UP
// clears and reads CUR_TICK
void sync_cur(Env& env, uint64_t lead);

// Time stands still from here, so cur is known exactly once it has caught
// up. Returns the rate to go back to.
uint64_t freeze_time(Env& env);

// Moves time forward with time_ns frozen afterwards and waits for cur
void step_to(Env& env, uint64_t tick);

// Registers and requests

void expect_reg(Env& env, uint32_t addr, uint32_t value, const char* what);

// CTRL with ENABLE set and SCRUB_EN as given
void scrub_on(Env& env, bool on);

// The model must take the test's own event as meant, or the checks after it
// prove nothing
void expect_outcome(Env& env, uint64_t index, uint8_t possible, unsigned code, const std::string& what);

// Every entry of the error log, through the model. The log holds 16, and one
// more may be written while it drains, so an 18th fails.
std::vector<LogEntry> read_log(Env& env);

// The entries as " ev#N CODE" for a message
std::string log_text(const std::vector<LogEntry>& entries);

// Empties the error log through the model and returns the code of each
// entry by event index
std::map<uint64_t, unsigned> drain_codes(Env& env);

// The code of the entry for an event, or 0 where the log has none
unsigned code_of(const std::map<uint64_t, unsigned>& codes, uint64_t index);

// Runs of values step apart, so 0, 1, 2, 5, 7, 8 reads "0 to 2, 5, 7 to 8"
std::string spans(std::vector<int> values, int step = 1);

// Index of the newest event, once every event is sent
uint64_t newest(Env& env);

// A tick 30 ahead of cur whose due list starts in level 0, so that no
// cascade meets its words first
uint64_t level0_tick(Env& env);

// Whether a wait for the book also needs m_exp free of a waiting request
enum class Port { kIgnored, kEmpty };

void wait_answered(Env& env, Port port, uint64_t limit);

// The (tick, handle) orders in tick and insertion order, with the DAY orders
// of a CLOSE placed right after the slot of the given tick
std::vector<unsigned> close_order(std::vector<std::pair<uint64_t, unsigned>> timed, uint64_t tick,
                                  const std::vector<unsigned>& day);

void expect_sequence(const std::vector<unsigned>& seen, const std::vector<unsigned>& expected, const std::string& what);

// Every request, for ordering and latency checks
struct RequestLog {
  std::vector<std::pair<uint64_t, mg::Request>> seen;
  void attach(Env& env);
};

// Requests and replies of one handle
struct Watch {
  unsigned handle = 0;
  std::vector<std::pair<uint64_t, mg::Request>> requests;
  std::vector<std::pair<uint64_t, uint32_t>> replies;

  void attach(Env& env);
  void follow(unsigned h);
  size_t count(unsigned gen) const;
};

// Requests and replies by handle
struct Traffic {
  std::map<unsigned, std::vector<std::pair<uint64_t, mg::Request>>> requests;
  std::map<unsigned, std::vector<std::pair<uint64_t, uint32_t>>> replies;
  std::vector<std::pair<uint64_t, mg::Request>> all;

  void attach(Env& env);
  size_t count(unsigned handle) const;
};

void detach(Env& env);

// Inserts h two ticks ahead with the book holding its reply, and returns
// its request once it has been seen
mg::Request held_request(Env& env, Watch& watch, unsigned h, uint64_t limit);

// CLOSE and ROLL events from the book, each queued once the one ahead has
// been taken, so that the next one is chosen from the model's state. With an
// event gap of 2 they run back to back.
struct SessionStream {
  bool on = false;
  uint64_t sent = 0;
  std::function<bool(mg::Event&)> next;

  void begin(Env& env);
  void taken(Env& env, const mg::EventRecord& record);
};

// Faults

// Two flipped bits are detected by SECDED but cannot be corrected
void corrupt(Env& env, Ram ram, unsigned addr);

// FAULT_INFO source field
enum FaultSource : int { kAnySource = -1, kFrontEnd = 0, kTickEngine = 1, kEmitter = 2, kAudit = 3 };

// What wait_fault reads once STATUS.FAULT is seen
enum FaultRead : unsigned {
  kReadNothing = 0,
  kReadCause = 1,
  kReadCur = 2,
  kReadIrq = 4,
};

// Polls STATUS every 8 cycles for FAULT and tells the model. kReadCause
// checks FAULT_INFO for cause 1 (and the source, if one is given) before the
// model hears of it, kReadCur then reads CUR_TICK and kReadIrq IRQ_STATUS.
// hit names the event that met the error, which the model then rejects
// with RECOVERING. Returns the cycle in which FAULT was seen.
uint64_t wait_fault(Env& env, uint64_t limit, unsigned reads, int source = kAnySource, int64_t hit = -1);

// Double-bit error under a book event
uint64_t strike_order(Env& env, unsigned victim, const mg::Event& event, unsigned reads);

// The same with the model told which event met the error. Nothing else may
// be sent until FAULT is seen, so that its log entry is the newest.
uint64_t strike_known(Env& env, unsigned victim, const mg::Event& event, int source);

// Rebuild

// How closely the rebuild steps read STATUS
enum class Clearing {
  // only REBUILD_READY is looked for
  kUnchecked,
  // FAULT stays set until REBUILD_READY
  kFault,
  // as kFault, and REBUILD_READY comes without CLEARING or SNAPSHOT and raises IRQ_STATUS
  kReady,
  // CLEARING rises with FAULT right after REBUILD_REQ and stays set but for
  // one poll, and REBUILD_READY comes with FAULT alone
  kStrict,
};

// Returns the access cycle of the CTRL write
uint64_t request_rebuild(Env& env, Clearing check, uint32_t ctrl = MG_GTD_CTRL_ENABLE);

// STATUS is read every poll cycles, 8 so that the snapshot can start right
// away and 0 for the exact cycle. idle runs between polls, for a book that
// keeps sending. Returns the access cycle of the read that saw REBUILD_READY.
uint64_t wait_rebuild_ready(Env& env, uint64_t limit, Clearing check, unsigned poll,
                            const std::function<void()>& idle = nullptr);

// Whether the book answers every request it has received before SNAP_BEGIN,
// as its contract asks, or sends it at once
enum class Snapshot { kAfterReplies, kNow };

// The book's resting orders in insertion order. live is called after each
// record to interleave other events.
void send_snapshot(Env& env, Snapshot when, const std::function<void(size_t)>& live = nullptr);

// Waits up to limit cycles for the snapshot to be sent, then reads STATUS
// every poll cycles until it shows neither FAULT nor SNAPSHOT. Returns the
// access cycle of that read.
uint64_t wait_recovered(Env& env, uint64_t limit, unsigned poll);

// The whole rebuild from the book's snapshot, with the error log drained first
void rebuild(Env& env, Clearing check);

// Handle reuse after a held stale-reject, which random_release runs as well

struct ReuseCase {
  unsigned opcode;
  bool busy;
  int gap;
  unsigned later = 0;
};

void reuse_case(Env& env, Watch& watch, unsigned h, const ReuseCase& c, const std::vector<unsigned>& fillers,
                unsigned spare, bool exact);

}  // namespace tb
