#include "mg_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace mg {

namespace {

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

}  // namespace

const char* opcode_name(unsigned opcode) {
  static const char* names[] = {"OPC0", "INSERT", "CANCEL", "FILL", "AMEND", "CLOSE",
                                "ROLL", "SNAP_BEGIN", "SNAP_ORDER", "SNAP_END"};
  return opcode < 10 ? names[opcode] : "OPC?";
}

const char* error_name(unsigned code) {
  static const char* names[] = {"NONE", "FRAMING", "OPCODE", "NOT_ENABLED", "ELAPSED",
                                "PAST_HORIZON", "HANDLE_LIVE", "HANDLE_RANGE", "CLASS",
                                "SESSION_CLOSED", "DATE_RANGE", "CLOSE_CLOSED", "ROLL_DATE",
                                "ROLL_OPEN", "ROLL_POOL", "SNAP_MISPLACED", "RECOVERING"};
  return code < 17 ? names[code] : "ERR?";
}

// Timeline

void Timeline::push(uint64_t ns) {
  uint64_t cycle = ns_.size();
  uint64_t tick = ns / kNsPerTick;
  ns_.push_back(ns);
  if (cycle == epoch_ || cycle == 0)
    max_tick_.push_back(tick);
  else
    max_tick_.push_back(std::max(max_tick_[cycle - 1], tick));
}

void Timeline::restart(uint64_t cycle) {
  epoch_ = std::max(epoch_, cycle);
  for (uint64_t c = cycle; c < ns_.size(); ++c) {
    uint64_t tick = ns_[c] / kNsPerTick;
    max_tick_[c] = c == epoch_ ? tick : std::max(max_tick_[c - 1], tick);
  }
}

uint64_t Timeline::ns_at(uint64_t cycle) const {
  if (cycle >= ns_.size()) throw StimulusError(format("time_ns for cycle %lu not committed", (unsigned long)cycle));
  return ns_[cycle];
}

uint64_t Timeline::max_tick_by(uint64_t cycle) const {
  if (cycle >= ns_.size())
    throw StimulusError(format("time_ns for cycle %lu not committed", (unsigned long)cycle));
  return max_tick_[cycle];
}

uint64_t Timeline::crossing(uint64_t tick) const {
  auto begin = max_tick_.begin() + std::min<uint64_t>(epoch_, max_tick_.size());
  auto it = std::lower_bound(begin, max_tick_.end(), tick);
  return it == max_tick_.end() ? kNever : uint64_t(it - max_tick_.begin());
}

// Events

Event Event::order(unsigned opcode, unsigned handle, unsigned gen, unsigned cls,
                   uint64_t expiry_ns, unsigned session, unsigned date) {
  Event e;
  e.beat0 = uint64_t(opcode & 0xF) | uint64_t(cls & 3) << 4 | uint64_t(handle & 0xFFFF) << 8 |
            uint64_t(gen & 0xFF) << 24 | uint64_t(session & 7) << 32 |
            uint64_t(date & 0xFFFF) << 40;
  e.beat1 = cls == kTime ? expiry_ns : 0;
  return e;
}

Event Event::time_order(unsigned opcode, unsigned handle, unsigned gen, uint64_t expiry_ns) {
  return order(opcode, handle, gen, kTime, expiry_ns, 0, 0);
}

Event Event::day_order(unsigned opcode, unsigned handle, unsigned gen, unsigned session) {
  return order(opcode, handle, gen, kDay, 0, session, 0);
}

Event Event::gtd_order(unsigned opcode, unsigned handle, unsigned gen, unsigned date) {
  return order(opcode, handle, gen, kGtd, 0, 0, date);
}

Event Event::remove(unsigned opcode, unsigned handle, unsigned gen) {
  return order(opcode, handle, gen, 0, 0, 0, 0);
}

Event Event::close(unsigned session, uint64_t close_ns) {
  Event e = order(kClose, 0, 0, 0, 0, session, 0);
  e.beat1 = close_ns;
  return e;
}

Event Event::roll(unsigned date, unsigned session) {
  return order(kRoll, 0, 0, 0, 0, session, date);
}

Event Event::raw(uint64_t beat0, uint64_t beat1) {
  Event e;
  e.beat0 = beat0;
  e.beat1 = beat1;
  return e;
}

std::string Event::text() const {
  if (framing) return "FRAMING";
  unsigned op = opcode();
  switch (op) {
    case kInsert:
    case kAmend:
    case kSnapOrder:
      if (cls() == kTime)
        return format("%s h=%u g=%u TIME e=%lu T=%lu", opcode_name(op), handle(), gen(),
                      (unsigned long)expiry(), (unsigned long)tick_of_expiry(expiry()));
      if (cls() == kDay) return format("%s h=%u g=%u DAY s=%u", opcode_name(op), handle(), gen(), session());
      if (cls() == kGtd) return format("%s h=%u g=%u GTD d=%u", opcode_name(op), handle(), gen(), date());
      return format("%s h=%u g=%u class=%u", opcode_name(op), handle(), gen(), cls());
    case kCancel:
    case kFill:
      return format("%s h=%u g=%u", opcode_name(op), handle(), gen());
    case kClose:
      if (!beat1) return format("CLOSE s=%u", session());
      return format("CLOSE s=%u c=%lu T_c=%lu", session(), (unsigned long)beat1, (unsigned long)close_tick());
    case kRoll:
      return format("ROLL d=%u s=%u", date(), session());
    default:
      return format("%s beat0=%016lx", opcode_name(op), (unsigned long)beat0);
  }
}

Request Request::decode(uint64_t data) {
  Request r;
  r.tag = data & 0x1F;
  r.cls = (data >> 5) & 3;
  r.overdue = (data >> 7) & 1;
  r.handle = (data >> 8) & 0xFFFF;
  r.gen = (data >> 24) & 0xFF;
  r.key = uint32_t(data >> 32);
  return r;
}

std::string Counter::text() const {
  if (lo == hi) return format("%lu", (unsigned long)lo);
  return format("%lu..%lu", (unsigned long)lo, (unsigned long)hi);
}

// Model

Model::Model(const Params& params) : params_(params) { reset(0); }

void Model::reset(uint64_t cycle) {
  timeline_.restart(cycle);
  parse_ = kExpectBeat0;
  index_ = 0;
  epoch_ = 0;
  records_.clear();
  enabled_ = false;
  enabled_once_ = false;
  enable_guard_until_ = 0;
  fault_ = rebuild_ready_ = snapshot_ = clearing_ = false;
  fault_cycle_ = 0;
  fault_cur_known_ = false;
  fault_cur_ = 0;
  last_time_sent_ = {0, 0};
  wiped_.assign(size_t(1) << 16, -1);
  snap_due_.clear();
  overdue_pos_ = 0;
  overdue_phase_ = false;
  overdue_sent_ = 0;
  overdue_list_ = false;
  overdue_kept_ = false;
  snapshot_fault_ = false;
  overdue_hold_ = -1;
  overdue_holds_.clear();
  due_ticks_.clear();
  cur_lo_ = 0;
  cur_lo_cycle_ = 0;
  last_request_cycle_ = 0;
  last_time_tick_ = 0;
  last_event_cycle_ = cycle;
  date_ = 0;
  roll_bucket_ = -1;
  history_.assign(params_.sessions, BucketHistory());
  open_.assign(params_.sessions, true);
  live_.assign(size_t(1) << 16, -1);
  open_filings_.assign(size_t(1) << 16, {});
  filings_.clear();
  repop_of_handle_.clear();
  held_inserts_.clear();
  seq_ = 0;
  wheel_.clear();
  buckets_.assign(params_.sessions, {});
  date_lists_.clear();
  closes_.clear();
  close_head_ = 0;
  dropped_hi_ = 0;
  for (auto& chain : log_chains_) chain.clear();
  for (int64_t& last : last_logged_) last = -1;
  log_states_.assign(1, LogState());
}

void Model::set_enable(bool on, uint64_t cycle) {
  if (on == enabled_) return;
  if (index_ && last_event_cycle_ + params_.latency_max + 8 > cycle)
    throw StimulusError("ENABLE changed while an event was in flight");
  if (on && !enabled_once_) {
    // cur takes now_tick, which may still lag a step by up to 64 cycles
    uint64_t from = cycle > uint64_t(params_.latency_max) ? cycle - params_.latency_max : 0;
    cur_lo_ = timeline_.ns_at(from) / kNsPerTick;
    cur_lo_cycle_ = cycle;
    // Before the first enable cur followed now_tick, so older time no longer bounds it
    timeline_.restart(cycle > 1100 ? cycle - 1100 : 0);
    enabled_once_ = true;
  }
  enabled_ = on;
  enable_guard_until_ = cycle + 8;
}

void Model::write_date(unsigned date) {
  if (!enabled_once_) date_ = date & 0xFFFF;
}

// The counters are cleared on a quiet block, so every entry has been checked
void Model::clear_counters() {
  ++epoch_;
  dropped_hi_ = 0;
  log_settle(kNever);
  for (LogState& state : log_states_) state.lost_lo = state.lost_hi = 0;
  log_merge();
}

uint64_t Model::cur_hi(uint64_t cycle) const {
  return std::max(cur_lo_, timeline_.max_tick_by(cycle));
}

// Ticks are deferred in FAULT, so cur stays where the fault found it
uint64_t Model::cur_ceiling(uint64_t cycle) const {
  if (!fault_) return cur_hi(cycle);
  return fault_cur_known_ ? fault_cur_ : cur_hi(std::min(cycle, fault_cycle_));
}

void Model::note_cur_at_least(uint64_t tick, uint64_t cycle) {
  if (enabled_once_ && tick > cur_hi(cycle))
    mismatch(format("CUR_TICK reads %lu, ahead of time_ns (tick %lu)", (unsigned long)tick,
                    (unsigned long)cur_hi(cycle)));
  if (enabled_once_ && tick < cur_lo_)
    mismatch(format("CUR_TICK reads %lu but cur already reached %lu", (unsigned long)tick,
                    (unsigned long)cur_lo_));
  if (tick > cur_lo_) {
    cur_lo_ = tick;
    cur_lo_cycle_ = cycle;
  }
  if (!fault_) return;
  if (fault_cur_known_ && tick != fault_cur_)
    mismatch(format("CUR_TICK moved from %lu to %lu in FAULT", (unsigned long)fault_cur_, (unsigned long)tick));
  fault_cur_known_ = true;
  fault_cur_ = tick;
}

// The FAULT was seen at this cycle. An event still in flight may be the one
// that hit the error, so its outcome is left open and the test judges it.
// Events ahead of a known hit took effect before it.
void Model::enter_fault(uint64_t cycle, int64_t hit) {
  if (!fault_) fault_cycle_ = cycle;
  fault_ = true;
  // A fault during the snapshot keeps the overdue list for the next rebuild
  if (snapshot_) {
    snapshot_fault_ = true;
    overdue_kept_ = overdue_list_;
  }
  // CLOSE and ROLL are granted in every audit state, so they keep their effect
  for (auto& r : records_)
    if ((r.possible & kEffect) && r.cycle + params_.latency_max >= cycle && !r.event.framing &&
        r.event.opcode() >= kInsert && r.event.opcode() <= kAmend && int64_t(r.index) > hit) {
      r.possible = kEffect | kStale | kRejected;
      r.code = kErrRecovering;
    }
  if (hit < 0) return;

  // The hit event is logged when its operation issues, which the caller
  // keeps ahead of every later rejected event
  EventRecord& r = records_.at(size_t(hit));
  unsigned op = r.event.opcode();
  if (r.event.framing || op < kInsert || op > kAmend || r.possible == kRejected)
    throw StimulusError("ev#" + std::to_string(hit) + " " + r.event.text() + " cannot have met the error");
  undo_effect(r);
  r.possible = kRejected;
  r.code = kErrRecovering;
  count_log_entry(r, kChainHit);
}

void Model::undo_effect(EventRecord& r) {
  if (r.filing < 0) return;
  Filing& f = filings_[r.filing];
  if (f.state == kWheel || f.state == kBucket || f.state == kDateList) {
    unplace(f);
    f.state = kRemoved;
  } else if (f.state == kSkipped) {
    f.state = kRemoved;
  }
  if (live_[f.handle] == int64_t(f.id)) live_[f.handle] = -1;
  if (f.replaces >= 0 && filings_[f.replaces].kept_unless == int64_t(r.index)) {
    Filing& old = filings_[f.replaces];
    old.kept_unless = -1;
    if (live_[f.handle] < 0) live_[f.handle] = old.id;
  }
}

namespace {

bool undecided(const EventRecord& r) { return (r.possible & kRejected) && r.possible != kRejected; }

}  // namespace

// A request or the end of the test settles an undecided INSERT or AMEND. A
// rejection found without its log entry joins the log chain of its place
// behind the entries found so far, which is its place only while no younger
// event has an entry there.
void Model::decide(EventRecord& r, bool effect) {
  if (!undecided(r)) return;
  if (effect) {
    // Only a stale AMEND has no filing of its own
    r.possible = r.filing >= 0 ? uint8_t(kEffect) : uint8_t(r.possible & ~kRejected);
    if (r.filing < 0 || filings_[r.filing].replaces < 0) return;
    Filing& old = filings_[filings_[r.filing].replaces];
    old.kept_unless = -1;
    old.removed_by = r.index;
    if (old.state == kWheel || old.state == kBucket || old.state == kDateList) {
      unplace(old);
      old.state = kRemoved;
    }
    return;
  }
  undo_effect(r);
  r.possible = kRejected;
  if (r.logged) return;
  LogChain chain = r.code == kErrHandleLive ? kChainLive : kChainQueue;
  if (!log_chains_[chain].empty() && log_chains_[chain].back().index > r.index)
    throw StimulusError("ev#" + std::to_string(r.index) + " " + r.event.text() +
                        " turned out rejected after a younger entry; read the error log first");
  r.log_chain = chain;
  count_log_entry(r, chain);
}

// The book's contract has it accept no later than an INSERT that reuses the
// handle. A book that breaks it may still accept before the INSERT issues, so
// the filing is made now, for its place in insertion order, and linked only
// when that accept comes.
void Model::hold_insert(const EventRecord& record) {
  const Filing& live = filings_[live_[record.event.handle()]];
  HeldInsert held;
  held.record = record.index;
  held.frees = live.cond_on >= 0 ? uint32_t(live.cond_on) : live.id;
  held.filing = new_filing(record.event, record.event.cls(), record.index);
  filings_[held.filing].state = kRemoved;
  held_inserts_.push_back(held);
}

// The INSERT issues 4 to 64 cycles after its last beat, and the handle is
// free from the accept on. An accept in the first 3 cycles files the INSERT,
// one in the next 61 leaves both outcomes open and a later one changes nothing.
void Model::reopen_inserts(uint32_t frees, uint64_t cycle) {
  for (auto it = held_inserts_.begin(); it != held_inserts_.end();) {
    if (it->frees != frees) {
      ++it;
      continue;
    }
    HeldInsert held = *it;
    it = held_inserts_.erase(it);
    EventRecord& r = records_[held.record];
    if (r.logged || r.possible != kRejected || cycle > r.cycle + params_.latency_max) continue;
    unsigned handle = r.event.handle();
    if (fault_) throw StimulusError("accept in FAULT just after the refused " + r.event.text());
    if (live_[handle] >= 0) {
      if (handle_uncertain(handle)) throw StimulusError("two INSERTs of one handle ahead of its accept");
      continue;
    }
    drop_log_entry(r);
    Filing& f = filings_[held.filing];
    f.maybe = cycle >= r.cycle + params_.latency_min;
    r.possible = uint8_t(f.maybe ? kEffect | kRejected : kEffect);
    r.code = f.maybe ? kErrHandleLive : kErrNone;
    r.log_chain = -1;
    r.filing = f.id;
    drop_repop(handle);
    live_[handle] = f.id;
    place(f);
  }
}

// The entry is not yet written, since its window opens 20 cycles after the
// last beat, but a pop may have let some outcomes check it already
void Model::drop_log_entry(const EventRecord& r) {
  auto& chain = log_chains_[kChainLive];
  size_t at = 0;
  while (at < chain.size() && chain[at].index != r.index) ++at;
  if (at == chain.size()) return;
  for (const LogState& state : log_states_)
    if (state.checked[kChainLive] > at)
      throw StimulusError("error log pop inside the window of the refused " + r.event.text());
  chain.erase(chain.begin() + long(at));
}

// Error log

void Model::count_log_entry(const EventRecord& record, LogChain chain) {
  bool live = chain == kChainLive;
  LogEntry entry;
  entry.index = record.index;
  entry.early = record.cycle + uint64_t(live ? params_.live_log_early : params_.log_early);
  entry.late = record.cycle + uint64_t(live ? params_.live_log_late : params_.log_late);
  log_chains_[chain].push_back(entry);
}

namespace {

void check_entries(uint64_t depth, uint64_t count, uint64_t& level, uint64_t& lost_lo, uint64_t& lost_hi) {
  uint64_t kept = std::min(count, depth - std::min(depth, level));
  level += kept;
  lost_lo += count - kept;
  lost_hi += count - kept;
}

}  // namespace

// Entries whose window has closed before this cycle have been checked
void Model::log_settle(uint64_t cycle) {
  uint64_t depth = uint64_t(params_.errlog_depth);
  for (LogState& state : log_states_)
    for (int c = 0; c < kChains; ++c) {
      const auto& chain = log_chains_[c];
      uint64_t count = 0;
      while (state.checked[c] < chain.size() && chain[state.checked[c]].late < cycle) {
        ++state.checked[c];
        ++count;
      }
      check_entries(depth, count, state.level, state.lost_lo, state.lost_hi);
    }
  log_merge();
}

// States that agree on the level and on the entries checked differ only in
// the lost count, which grows alike from there on, so they keep its range
void Model::log_merge() {
  std::map<std::vector<uint64_t>, LogState> merged;
  for (const LogState& state : log_states_) {
    std::vector<uint64_t> key{state.level};
    for (int c = 0; c < kChains; ++c) key.push_back(state.checked[c]);
    auto it = merged.find(key);
    if (it == merged.end()) {
      merged.emplace(key, state);
      continue;
    }
    it->second.lost_lo = std::min(it->second.lost_lo, state.lost_lo);
    it->second.lost_hi = std::max(it->second.lost_hi, state.lost_hi);
  }
  log_states_.clear();
  for (const auto& entry : merged) log_states_.push_back(entry.second);
  if (log_states_.size() > 20000) throw StimulusError("error log timing leaves too many outcomes open");
}

// A pop frees the head slot for every entry checked in its first access
// cycle or later. An entry whose window opens by then may have been checked
// either side of it, and each chain is checked in its own order.
void Model::log_popped(uint64_t access) {
  log_settle(access);
  uint64_t depth = uint64_t(params_.errlog_depth);
  std::vector<LogState> next;
  for (const LogState& state : log_states_) {
    size_t last[kChains];
    for (int c = 0; c < kChains; ++c) {
      const auto& chain = log_chains_[c];
      last[c] = state.checked[c];
      while (last[c] < chain.size() && chain[last[c]].early < access) ++last[c];
    }
    for (size_t a = state.checked[0]; a <= last[0]; ++a)
      for (size_t b = state.checked[1]; b <= last[1]; ++b)
        for (size_t h = state.checked[2]; h <= last[2]; ++h) {
          LogState branch = state;
          uint64_t count = (a - state.checked[0]) + (b - state.checked[1]) + (h - state.checked[2]);
          check_entries(depth, count, branch.level, branch.lost_lo, branch.lost_hi);
          branch.checked[0] = a;
          branch.checked[1] = b;
          branch.checked[2] = h;
          if (branch.level) --branch.level;
          next.push_back(branch);
        }
  }
  log_states_.swap(next);
  log_merge();
}

// A read sampling in this cycle sees every entry checked in an earlier one
void Model::log_bounds(uint64_t cycle, bool level, Counter& out) const {
  uint64_t depth = uint64_t(params_.errlog_depth);
  out.lo = kNever;
  out.hi = 0;
  for (const LogState& state : log_states_) {
    uint64_t sure = 0, maybe = 0;
    for (int c = 0; c < kChains; ++c) {
      const auto& chain = log_chains_[c];
      for (size_t k = state.checked[c]; k < chain.size() && chain[k].early < cycle; ++k) {
        ++maybe;
        if (chain[k].late < cycle) ++sure;
      }
    }
    uint64_t level_lo = state.level, level_hi = state.level, lo = state.lost_lo, hi = state.lost_hi, unused = 0;
    check_entries(depth, sure, level_lo, lo, unused);
    unused = 0;
    check_entries(depth, maybe, level_hi, unused, hi);
    out.lo = std::min(out.lo, level ? level_lo : lo);
    out.hi = std::max(out.hi, level ? level_hi : hi);
  }
}

Counter Model::errlog_lost(uint64_t cycle) const {
  Counter count;
  log_bounds(cycle, false, count);
  return count;
}

Counter Model::log_level(uint64_t cycle) const {
  Counter count;
  log_bounds(cycle, true, count);
  return count;
}

uint64_t Model::errlog_lost() const {
  Counter count = errlog_lost(kNever);
  if (count.lo != count.hi) throw StimulusError("CNT_ERRLOG_LOST is open between " + count.text());
  return count.lo;
}

uint64_t Model::log_occupancy() const {
  Counter count = log_level(kNever);
  if (count.lo != count.hi) throw StimulusError("ERRLOG_LEVEL is open between " + count.text());
  return count.lo;
}

uint64_t Model::time_key(uint64_t tick, uint64_t cur) const {
  if (tick >= cur) return tick;
  return cur - (cur - tick) % params_.horizon();
}

// cur lies somewhere in cur_lo..cur_hi when the request leaves
bool Model::time_key_ok(uint64_t tick, uint32_t key, uint64_t cycle) const {
  uint64_t horizon = params_.horizon();
  uint64_t first = time_key(tick, cur_lo_), last = time_key(tick, cur_hi(cycle));
  if ((last - first) / horizon > 4) return (key & (horizon - 1)) == (tick & (horizon - 1));
  for (uint64_t t = first; t <= last; t += horizon)
    if (uint32_t(t) == key) return true;
  return false;
}

// CTRL.REBUILD_REQ starts a rebuild from FAULT. While the block is out of
// FAULT, or clearing, ready or in a snapshot that no fault has ended, the
// rebuild that runs is the one asked for, so the write does nothing.
bool Model::rebuild_request(uint64_t cycle) {
  (void)cycle;
  if (!fault_ || clearing_ || rebuild_ready_ || (snapshot_ && !snapshot_fault_)) return false;
  // A fault in the snapshot ends it, and the next rebuild starts over
  snapshot_ = false;
  snapshot_fault_ = false;
  clearing_ = true;
  return true;
}

void Model::rebuild_ready(uint64_t cycle) {
  (void)cycle;
  if (!clearing_) mismatch("STATUS.REBUILD_READY without a rebuild request");
  clearing_ = false;
  rebuild_ready_ = true;
}

void Model::mismatch(const std::string& text) const { throw Mismatch(text); }

std::string Model::describe(uint32_t id) const {
  const Filing& f = filings_.at(id);
  std::string where;
  if (f.cls == kTime) where = format("TIME T=%lu", (unsigned long)f.tick);
  else if (f.cls == kDay) where = format("DAY s=%u", f.session);
  else where = format("GTD d=%u", f.date);
  return format("h=%u g=%u %s seq=%lu ev#%lu", f.handle, f.gen, where.c_str(),
                (unsigned long)f.seq, (unsigned long)f.event);
}

bool Model::handle_uncertain(unsigned handle) const {
  int64_t id = live_[handle];
  if (id < 0) return false;
  const Filing& f = filings_[id];
  if (f.maybe && records_[f.event].possible != kEffect) return true;
  if (f.cond_on >= 0) return true;
  return f.state == kSent;
}

// Below full size the bucket is the session field's low SESS_BITS bits
unsigned Model::bucket_of(const Event& event) const { return event.session() & unsigned(params_.sessions - 1); }

int Model::closed_buckets() const {
  return int(std::count(open_.begin(), open_.end(), false));
}

unsigned Model::buckets_open_mask() const {
  unsigned mask = 0;
  for (int k = 0; k < params_.sessions; ++k)
    if (open_[k]) mask |= 1u << k;
  return mask;
}

// Closes that may still wait for their close tick
uint64_t Model::waiting_closes() const {
  uint64_t count = 0;
  for (const CloseList& list : closes_)
    if (list.close_tick > cur_lo_) ++count;
  return count;
}

uint64_t Model::last_close_tick() const {
  uint64_t last = 0;
  for (const CloseList& list : closes_) last = std::max(last, list.close_tick);
  return last;
}

// An empty list still holds its pool list until cur reaches its close tick
uint64_t Model::undrained_closes() const {
  uint64_t count = 0;
  for (const CloseList& list : closes_)
    if (!list.finished || list.close_tick > cur_lo_ || (list.deferred && fault_)) ++count;
  return count;
}

// An overdue list counts as out until it is surely back
uint64_t Model::expected_pool() const {
  uint64_t held = undrained_closes();
  for (const OverdueHold& hold : overdue_holds_) held += hold.back_by == kNever;
  return uint64_t(params_.pool - params_.bound_lists() + closed_buckets()) - held;
}

Counter Model::pool(uint64_t cycle, const Request* on_port) const {
  uint64_t free = uint64_t(params_.pool - params_.bound_lists() + closed_buckets()) - undrained_closes();
  uint64_t sure = 0, maybe = 0;
  for (const OverdueHold& hold : overdue_holds_) {
    int state = overdue_state(hold, cycle, on_port);
    sure += state == 0;
    maybe += state == 1;
  }
  Counter count;
  count.hi = free - sure;
  count.lo = count.hi - maybe;
  return count;
}

// Records on the overdue list whose request must still leave
size_t Model::overdue_owed() const {
  size_t owed = 0;
  for (uint32_t id : snap_due_) owed += filings_[id].state == kOverdue && !filings_[id].ghost;
  return owed;
}

// 0 while POOL surely misses the list in this cycle, 1 while it may, 2 once
// it surely counts it again. The last overdue request on the port has been
// committed already.
int Model::overdue_state(const OverdueHold& hold, uint64_t cycle, const Request* on_port) const {
  if (cycle >= hold.back_by) return 2;
  if (cycle >= hold.back_from) return 1;
  bool current = overdue_hold_ >= 0 && &hold == &overdue_holds_[size_t(overdue_hold_)];
  if (current && hold.queued && !snapshot_ && on_port && on_port->overdue && overdue_owed() <= 1) return 1;
  return 0;
}

// A due list retires when the request of its last order is committed. A list
// whose pending orders are all optional, or that may still be on its way to
// the FIFO, counts only in the upper bound. So does an empty or cancelled-out
// list while an unretired list may sit ahead of it in the FIFO.
Counter Model::due_lists(uint64_t cycle, const Request* on_port) const {
  auto on_port_now = [&](const Filing& f) {
    return on_port && on_port->handle == f.handle && on_port->gen == f.gen && on_port->cls == f.cls;
  };
  Counter count;
  uint64_t ceiling = cur_ceiling(cycle);
  uint64_t first_place = kNever;

  // Level 0 slots of processed ticks
  std::map<uint64_t, bool> ticks;
  for (const auto& entry : wheel_) {
    uint64_t tick = entry.first.first;
    if (tick > ceiling) break;
    const Filing& f = filings_[entry.second];
    if (on_port_now(f)) continue;
    bool sure = tick <= cur_lo_ && !optional(f, cycle);
    ticks[tick] = ticks[tick] || sure;
  }
  for (const auto& tick : ticks) {
    if (tick.second) ++count.lo;
    ++count.hi;
    first_place = std::min(first_place, tick.first);
  }

  // Close lists
  std::vector<const CloseList*> idle;
  for (const CloseList& list : closes_) {
    if (list.finished && !list.members.empty()) continue;
    if (cycle < list.cycle + params_.latency_min || list.lo > ceiling) continue;
    bool deferred = list.deferred && fault_;
    bool due = cycle >= list.cycle + params_.latency_max && cur_lo_ >= list.hi && !deferred;
    bool pending = false, sure = false, committed = false;
    for (size_t k = list.pos; k < list.members.size(); ++k) {
      const Filing& f = filings_[list.members[k]];
      if (f.state != kCloseList) continue;
      if (on_port_now(f)) {
        committed = true;
        continue;
      }
      pending = true;
      sure = sure || !optional(f, cycle);
    }
    if (pending) {
      if (due && sure) ++count.lo;
      ++count.hi;
      first_place = std::min(first_place, list.lo);
    } else if (!committed) {
      idle.push_back(&list);
    }
  }

  // The overdue list after a rebuild goes ahead of every other, and it
  // retires one cycle before POOL counts it again
  for (const OverdueHold& hold : overdue_holds_) {
    if (!hold.queued) continue;
    int state = overdue_state(hold, cycle + 1, on_port);
    if (state == 2) continue;
    if (state == 0) ++count.lo;
    ++count.hi;
    first_place = 0;
  }
  for (const CloseList* list : idle)
    if (list->hi >= first_place || cycle <= list->cycle + 2 * params_.latency_max) ++count.hi;
  return count;
}

// Beats and events

const EventRecord* Model::on_beat(uint64_t data, bool last, uint64_t cycle) {
  switch (parse_) {
    case kExpectBeat0:
      if (last) {
        Event e;
        e.framing = true;
        e.beat0 = data;
        process(e, cycle, index_++);
        return &records_.back();
      }
      pending_beat0_ = data;
      parse_ = kExpectBeat1;
      return nullptr;
    case kExpectBeat1: {
      Event e;
      e.beat0 = pending_beat0_;
      e.beat1 = data;
      if (!last) {
        e.framing = true;
        parse_ = kDiscard;
      } else {
        parse_ = kExpectBeat0;
      }
      process(e, cycle, index_++);
      return &records_.back();
    }
    case kDiscard:
      if (last) parse_ = kExpectBeat0;
      return nullptr;
  }
  return nullptr;
}

void Model::process(const Event& event, uint64_t cycle, uint64_t index) {
  if (cycle < enable_guard_until_) throw StimulusError("event taken right after an ENABLE change");
  last_event_cycle_ = cycle;
  while (!held_inserts_.empty() && records_[held_inserts_.front().record].cycle + params_.latency_max < cycle)
    held_inserts_.pop_front();

  EventRecord record;
  record.index = index;
  record.cycle = cycle;
  record.event = event;
  record.epoch = epoch_;

  Check check = check_rules(event, cycle);
  if (check.code && !check.ambiguous) {
    record.possible = kRejected;
    record.code = check.code;
    record.log_chain = check.code == kErrHandleLive ? kChainLive : kChainQueue;
    count_log_entry(record, LogChain(record.log_chain));
    records_.push_back(record);
    if (check.code == kErrHandleLive && event.opcode() == kInsert) hold_insert(records_.back());
    return;
  }
  record.possible = kEffect;
  if (check.ambiguous) {
    unsigned op = event.opcode();
    if (op != kInsert && op != kSnapOrder && op != kAmend) throw StimulusError("ambiguous outcome for " + event.text());
    record.possible = kEffect | kRejected;
    record.code = check.code;
  }
  records_.push_back(record);
  apply(records_.back());
}

Model::Check Model::check_time(uint64_t tick, uint64_t cycle) {
  Check check;
  // cur can reach a tick in the cycle time_ns reaches it, and an order whose
  // last beat is 64 cycles or more ahead of that is still filed, so time_ns
  // up to 63 cycles on bounds cur at the issue
  uint64_t lo = cur_lo_;
  uint64_t hi = cur_hi(cycle + params_.latency_max - 1);
  uint64_t horizon = params_.horizon();
  if (tick <= lo) {
    check.code = kErrElapsed;
  } else if (tick <= hi) {
    // With cur free to move a horizon or more, the order may be PAST_HORIZON,
    // filed or ELAPSED, and a record holds only two of those
    if (tick - lo >= horizon)
      throw StimulusError(format("TIME order for tick %lu with cur anywhere in %lu..%lu", (unsigned long)tick,
                                 (unsigned long)lo, (unsigned long)hi));
    check.code = kErrElapsed;
    check.ambiguous = true;
  } else if (tick - lo >= horizon) {
    check.code = kErrPastHorizon;
    check.ambiguous = tick - hi < horizon;
  }
  return check;
}

// Free pool lists, a range because a drained list returns with a delay. In
// FAULT nothing drains, so a list that still owes two requests stays out.
// One more may be on the port, committed before the fault.
void Model::free_lists(uint64_t cycle, int64_t& lo, int64_t& hi) const {
  int closed = closed_buckets();
  int64_t sure = 0, maybe = 0;
  uint64_t budget = params_.latency_max;
  uint64_t queued = 0;
  for (size_t i = 0; i < closes_.size(); ++i) {
    const CloseList& list = closes_[i];
    bool deferred = list.deferred && fault_;
    if (deferred || list.close_tick > cur_ceiling(cycle + params_.latency_max)) {
      ++sure;
      continue;
    }
    if (list.finished && list.close_tick > cur_lo_) {
      ++maybe;
      continue;
    }
    if (list.finished) {
      // Give the pool the same 64 cycles to take a drained list back
      if (list.finished_cycle + params_.latency_max >= cycle) ++maybe;
      continue;
    }
    uint64_t remaining = 0;
    for (size_t k = list.pos; k < list.members.size(); ++k) {
      const Filing& f = filings_[list.members[k]];
      if (f.state == kCloseList && !optional(f, cycle)) ++remaining;
    }
    queued += remaining;
    if (remaining > 1 && fault_)
      ++sure;
    else if (remaining == 0 || queued <= budget)
      ++maybe;
    else
      ++sure;
  }

  // An overdue list is out from SNAP_BEGIN until it retires
  for (const OverdueHold& hold : overdue_holds_) {
    int late = overdue_state(hold, cycle + params_.latency_max, nullptr);
    if (!late)
      ++sure;
    else if (overdue_state(hold, cycle, nullptr) < 2)
      ++maybe;
  }
  hi = params_.pool - params_.bound_lists() + closed - sure;
  lo = hi - maybe;
}

Model::Check Model::check_roll_pool(uint64_t cycle) {
  int closed = closed_buckets();
  int64_t free_lo = 0, free_hi = 0;
  free_lists(cycle, free_lo, free_hi);
  Check check;
  if (free_lo >= closed) return check;
  if (free_hi < closed) {
    check.code = kErrRollPool;
    return check;
  }
  throw StimulusError(format("ROLL with %d closed buckets and %ld..%ld free lists", closed,
                             (long)free_lo, (long)free_hi));
}

Model::Check Model::check_rules(const Event& event, uint64_t cycle) {
  Check check;
  if (event.framing) {
    check.code = kErrFraming;
    return check;
  }
  unsigned op = event.opcode();
  auto reject = [&](unsigned code) {
    check.code = code;
    return check;
  };
  if (!enabled_) return reject(kErrNotEnabled);
  if (op < kInsert || op > kSnapEnd) return reject(kErrOpcode);
  if (fault_ && op <= kAmend) return reject(kErrRecovering);
  if (op == kSnapBegin && !rebuild_ready_) return reject(kErrSnapMisplaced);
  if ((op == kSnapOrder || op == kSnapEnd) && !snapshot_) return reject(kErrSnapMisplaced);
  bool has_handle = op == kInsert || op == kCancel || op == kFill || op == kAmend || op == kSnapOrder;
  if (has_handle && (event.handle() >> params_.node_aw)) return reject(kErrHandleRange);
  bool is_order = op == kInsert || op == kAmend || op == kSnapOrder;
  if (is_order && event.cls() == 3) return reject(kErrClass);
  if (is_order && event.cls() == kTime && op != kSnapOrder) {
    Check time = check_time(tick_of_expiry(event.expiry()), cycle);
    if (time.code) {
      if (time.ambiguous && op == kInsert && live_[event.handle()] >= 0)
        throw StimulusError("near-cur insert on a live handle");
      return time;
    }
  }
  // A DAY record of a closed bucket belongs to that bucket's waiting CLOSE list
  if (is_order && event.cls() == kDay && !open_[bucket_of(event)] && op != kSnapOrder)
    return reject(kErrSessionClosed);
  // Dates up to 2^15 back from D count as at or before D, the rest as after it
  unsigned offset = (event.date() - date_) & 0xFFFF;
  bool past = offset == 0 || offset >= 0x8000;
  if (is_order && event.cls() == kGtd) {
    bool ahead = offset >= 1 && offset <= unsigned(params_.dates);
    // A snapshot GTD record at or before D is filed under the bucket its ROLL named
    bool rolled = op == kSnapOrder && past && roll_bucket_ >= 0;
    if (!ahead && !rolled) return reject(kErrDateRange);
  }
  if (op == kSnapOrder && event.cls() == kDay && !past) return reject(kErrDateRange);
  if (op == kSnapOrder && event.cls() == kTime) {
    uint64_t tick = tick_of_expiry(event.expiry());
    uint64_t lo = cur_lo_, hi = cur_ceiling(cycle + params_.latency_max);
    if (tick > lo && tick - lo >= params_.horizon()) {
      if (tick <= hi || tick - hi < params_.horizon())
        throw StimulusError("snapshot record at the horizon edge: " + event.text());
      return reject(kErrPastHorizon);
    }
  }
  // Without an overdue list a record that needs it is turned away
  if (op == kSnapOrder && !overdue_list_) {
    int need = snap_overdue_need(event);
    if (need == 1) return reject(kErrSnapMisplaced);
    if (need == 2) {
      if (live_[event.handle()] >= 0) throw StimulusError("undecided snapshot record on a live handle");
      check.code = kErrSnapMisplaced;
      check.ambiguous = true;
      return check;
    }
  }
  if (op == kClose) {
    uint64_t tick = event.close_tick();
    uint64_t lo = cur_lo_, hi = cur_ceiling(cycle + params_.latency_max);
    if (tick > lo && tick - lo >= params_.horizon()) {
      if (tick <= hi || tick - hi < params_.horizon())
        throw StimulusError("close tick at the horizon edge: " + event.text());
      return reject(kErrPastHorizon);
    }
    if (!open_[bucket_of(event)]) return reject(kErrCloseClosed);
  }
  if (op == kRoll) {
    if (event.date() != ((date_ + 1) & 0xFFFF)) return reject(kErrRollDate);
    if (open_[bucket_of(event)]) return reject(kErrRollOpen);
    Check pool = check_roll_pool(cycle);
    if (pool.code) return pool;
  }
  if ((op == kInsert || op == kSnapOrder) && live_[event.handle()] >= 0) {
    if (handle_uncertain(event.handle()) && filings_[live_[event.handle()]].maybe)
      throw StimulusError("insert on a handle whose earlier insert is undecided");
    return reject(kErrHandleLive);
  }
  if ((op == kCancel || op == kFill || op == kAmend) && live_[event.handle()] >= 0) {
    const Filing& f = filings_[live_[event.handle()]];
    if (f.maybe && records_[f.event].possible != kEffect)
      throw StimulusError("event on a handle whose insert is undecided");
  }
  return check;
}

uint32_t Model::new_filing(const Event& event, unsigned cls, uint64_t event_index) {
  Filing f;
  f.id = uint32_t(filings_.size());
  f.handle = event.handle();
  f.gen = event.gen();
  f.cls = cls;
  f.session = bucket_of(event);
  f.date = event.date();
  f.tick = cls == kTime ? tick_of_expiry(event.expiry()) : 0;
  f.seq = seq_++;
  f.event = event_index;
  filings_.push_back(f);
  return f.id;
}

void Model::open_add(uint32_t id) { open_filings_[filings_[id].handle].push_back(id); }

void Model::open_remove(uint32_t id) {
  auto& list = open_filings_[filings_[id].handle];
  list.erase(std::remove(list.begin(), list.end(), id), list.end());
}

void Model::place(Filing& f) {
  if (f.cls == kTime) {
    wheel_.emplace(std::make_pair(f.tick, f.seq), f.id);
    f.state = kWheel;
  } else if (f.cls == kDay) {
    buckets_[f.session][f.seq] = f.id;
    f.state = kBucket;
  } else {
    date_lists_[f.date][f.seq] = f.id;
    f.state = kDateList;
  }
  open_add(f.id);
}

void Model::unplace(Filing& f) {
  switch (f.state) {
    case kWheel: {
      auto range = wheel_.equal_range(std::make_pair(f.tick, f.seq));
      for (auto it = range.first; it != range.second; ++it)
        if (it->second == f.id) {
          wheel_.erase(it);
          break;
        }
      break;
    }
    case kBucket:
      buckets_[f.session].erase(f.seq);
      break;
    case kDateList:
      date_lists_[f.date].erase(f.seq);
      break;
    default:
      break;
  }
  open_remove(f.id);
}

bool Model::detach(Filing& f, uint64_t cycle, uint64_t event_index) {
  switch (f.state) {
    case kWheel:
      if (f.tick > cur_hi(cycle + params_.latency_max)) {
        unplace(f);
        f.state = kRemoved;
        return false;
      }
      f.ghost = true;
      f.deadline = cycle + params_.request_window;
      f.race_event = event_index;
      return true;
    case kBucket:
    case kDateList:
      unplace(f);
      f.state = kRemoved;
      return false;
    case kCloseList:
      // A list still waiting for its close tick is not due yet
      if (closes_[f.close_list].lo > cur_ceiling(cycle + params_.latency_max)) {
        open_remove(f.id);
        f.state = kRemoved;
        return false;
      }
      f.ghost = true;
      f.deadline = cycle + params_.request_window;
      f.race_event = event_index;
      return true;
    case kOverdue:
      f.ghost = true;
      f.deadline = cycle + params_.request_window;
      f.race_event = event_index;
      return true;
    case kSent:
      f.race_event = event_index;
      return true;
    default:
      mismatch("model: detach of a filing that is not live: " + describe(f.id));
  }
}

void Model::apply(EventRecord& record) {
  const Event& e = record.event;
  unsigned op = e.opcode();
  unsigned handle = e.handle();
  switch (op) {
    case kInsert: {
      drop_repop(handle);
      uint32_t id = new_filing(e, e.cls(), record.index);
      Filing& f = filings_[id];
      f.maybe = record.possible != kEffect;
      record.filing = id;
      live_[handle] = id;
      place(f);
      break;
    }
    case kCancel:
    case kFill:
    case kAmend: {
      int64_t live = live_[handle];
      if (live < 0 || filings_[live].gen != e.gen()) {
        // An AMEND near cur is ELAPSED or else stale
        record.possible = uint8_t(kStale | (record.possible & kRejected));
        break;
      }
      if (record.possible & kRejected) {
        amend_near_cur(record, uint32_t(live));
        break;
      }
      filings_[live].removed_by = record.index;
      bool racing = detach(filings_[live], record.cycle, record.index);
      live_[handle] = -1;
      if (op == kAmend) {
        uint32_t id = new_filing(e, e.cls(), record.index);
        Filing& f = filings_[id];
        if (racing) f.cond_on = f.first_request = live;
        record.filing = id;
        live_[handle] = id;
        place(f);
      }
      break;
    }
    case kClose:
      do_close(bucket_of(e), e.close_tick(), record.cycle);
      break;
    case kRoll:
      do_roll(e.date(), bucket_of(e));
      break;
    case kSnapBegin:
      snap_begin(record.cycle);
      break;
    case kSnapOrder:
      snap_order(record);
      break;
    case kSnapEnd:
      for (CloseList& list : closes_) list.deferred = false;
      snapshot_ = false;
      snapshot_fault_ = false;
      fault_ = false;
      fault_cur_known_ = false;
      overdue_phase_ = true;
      overdue_pos_ = 0;
      // The overdue list goes to the front of the due FIFO, and one with
      // nothing owed may retire as soon as the drain finds it
      for (size_t k = 0; k < overdue_holds_.size(); ++k) {
        OverdueHold& hold = overdue_holds_[k];
        hold.queued = true;
        if (hold.back_from == kNever && (int(k) != overdue_hold_ || !overdue_owed())) hold.back_from = record.cycle;
      }
      break;
    default:
      break;
  }
}

// A new order on the handle drops a refiled copy not yet sent
void Model::drop_repop(unsigned handle) {
  auto repop = repop_of_handle_.find(handle);
  if (repop == repop_of_handle_.end()) return;
  Filing& old = filings_[repop->second];
  if (old.handle == handle && old.repop && old.state != kSent) old.repop_sure = false;
  repop_of_handle_.erase(repop);
}

bool Model::may_be_due(const Filing& f, uint64_t cycle) const {
  switch (f.state) {
    case kWheel: return f.tick <= cur_hi(cycle + params_.latency_max);
    case kBucket:
    case kDateList: return false;
    default: return true;
  }
}

// An AMEND to a tick near cur is either ELAPSED, which leaves the order where
// it was, or refiles it at the new tick. Both filings stay until a request,
// the error log or the end of the test tells which. We take only orders that
// cannot be due before the AMEND issues, so the old filing is not racing a
// request of its own.
void Model::amend_near_cur(EventRecord& record, uint32_t old_id) {
  const Filing& old = filings_[old_id];
  if (old.maybe && records_[old.event].possible != kEffect)
    throw StimulusError("AMEND near cur of an order whose own event is undecided: " + record.event.text());
  if (may_be_due(old, record.cycle) || old.cond_on >= 0 || old.repop || old.kept_unless >= 0)
    throw StimulusError("AMEND near cur of an order that may be due: " + record.event.text());
  uint32_t id = new_filing(record.event, record.event.cls(), record.index);
  filings_[old_id].kept_unless = int64_t(record.index);
  Filing& f = filings_[id];
  f.maybe = true;
  f.replaces = old_id;
  record.filing = id;
  live_[f.handle] = id;
  place(f);
}

// Clearing wiped every node, so each order the block held is forgotten here.
// Its old filing is kept by handle to find where a snapshot record belongs.
void Model::snap_begin(uint64_t cycle) {
  // The overdue list comes from the pool, if it has one left, unless a fault
  // in the last snapshot kept one
  if (overdue_kept_) {
    overdue_list_ = true;
    overdue_kept_ = false;
  } else {
    int64_t free_lo = 0, free_hi = 0;
    overdue_list_ = false;
    overdue_hold_ = -1;
    free_lists(cycle, free_lo, free_hi);
    if (free_lo <= 0 && free_hi > 0)
      throw StimulusError(format("SNAP_BEGIN with %ld..%ld free pool lists", (long)free_lo, (long)free_hi));
    overdue_list_ = free_hi > 0;
    if (overdue_list_) {
      overdue_holds_.push_back(OverdueHold());
      overdue_hold_ = int(overdue_holds_.size()) - 1;
    }
  }
  rebuild_ready_ = false;
  snapshot_ = true;
  snap_due_.clear();
  overdue_sent_ = 0;
  wiped_.assign(size_t(1) << 16, -1);
  // Waiting lists stay in place and are filled again from the snapshot
  for (CloseList& list : closes_)
    if (!list.finished) list.members.resize(list.pos);
  due_ticks_.clear();
  for (auto& f : filings_) {
    switch (f.state) {
      case kWheel:
        due_ticks_.push_back(f.tick);
        unplace(f);
        break;
      case kBucket:
      case kDateList:
        unplace(f);
        break;
      case kCloseList:
      case kSent:
      case kOverdue:
        open_remove(f.id);
        break;
      default:
        continue;
    }
    if (f.state != kSent) wiped_[f.handle] = f.id;
    f.state = kRemoved;
  }
  std::sort(due_ticks_.begin(), due_ticks_.end());
  live_.assign(size_t(1) << 16, -1);
}

// Whether the block may still hold a due list for this tick, because an
// order of the tick had not been committed at the fault
bool Model::tick_list_may_wait(uint64_t tick) const {
  return std::binary_search(due_ticks_.begin(), due_ticks_.end(), tick);
}

void Model::snap_order(EventRecord& record) {
  const Event& e = record.event;
  unsigned handle = e.handle();
  uint32_t id = new_filing(e, e.cls(), record.index);
  Filing& f = filings_[id];
  record.filing = id;
  live_[handle] = id;
  f.maybe = record.possible != kEffect;
  const Filing* old = wiped_filing(e);

  if (f.cls != kTime) {
    snap_session_record(f);
    return;
  }

  if (!snap_due(e)) {
    place(f);
    return;
  }

  // A due record goes back on the list of its tick or, if the fault lost
  // that list, onto the overdue list. Both stay open unless a later order
  // was surely sent already, or no list of its tick can still wait.
  snap_due_.push_back(id);
  if (!old && tick_list_may_wait(f.tick)) {
    place(f);
    return;
  }
  f.lost = !old || std::make_pair(old->tick, old->seq) < last_time_sent_;
  if (f.lost) {
    f.state = kOverdue;
    open_add(id);
  } else {
    place(f);
  }
}

// The order the block held for this record before the clearing
const Model::Filing* Model::wiped_filing(const Event& e) const {
  int64_t id = wiped_[e.handle()];
  if (id < 0) return nullptr;
  const Filing& old = filings_[id];
  uint64_t tick = e.cls() == kTime ? tick_of_expiry(e.expiry()) : 0;
  if (old.gen != e.gen() || old.cls != e.cls() || (old.cls == kTime && old.tick != tick)) return nullptr;
  return &old;
}

bool Model::snap_due(const Event& e) const {
  uint64_t tick = tick_of_expiry(e.expiry());
  if (fault_cur_known_) return tick <= fault_cur_;
  if (tick > cur_lo_ && tick <= cur_hi(fault_cycle_))
    throw StimulusError("snapshot record near cur while CUR_TICK in FAULT is unknown: " + e.text());
  return tick <= cur_lo_;
}

// 0 when the record has a place of its own, 1 when it surely goes onto the
// overdue list, 2 when a due TIME record may find the list of its tick
// still waiting
int Model::snap_overdue_need(const Event& e) const {
  if (e.cls() == kTime) {
    if (!snap_due(e)) return 0;
    const Filing* old = wiped_filing(e);
    if (!old) return tick_list_may_wait(tick_of_expiry(e.expiry())) ? 2 : 1;
    return std::make_pair(old->tick, old->seq) < last_time_sent_ ? 1 : 2;
  }
  unsigned ahead = (e.date() - date_) & 0xFFFF;
  if (e.cls() == kGtd && ahead != 0 && ahead < 0x8000) return 0;
  bool open_bucket = false;
  int target = snap_target(bucket_of(e), e.date(), open_bucket);
  return open_bucket || target >= 0 ? 0 : 1;
}

bool Model::list_waiting(const CloseList& list) const { return !list.finished || list.members.empty(); }

// The list a DAY record, or a GTD record at or before D, belongs to: the
// bucket's current list from its last reopening on, the previous list from
// that one's reopening on while it still waits, and none otherwise
int Model::snap_target(unsigned session, unsigned date, bool& open_bucket) const {
  const BucketHistory& h = history_[session];
  auto back = [&](unsigned d) { return (date_ - d) & 0xFFFF; };
  open_bucket = false;
  if (!h.reopened || back(date) <= back(h.reopen_date)) {
    if (open_[session]) {
      open_bucket = true;
      return -1;
    }
    return h.current_close >= 0 && list_waiting(closes_[h.current_close]) ? h.current_close : -1;
  }
  bool previous = h.previous >= 0 && list_waiting(closes_[h.previous]) &&
                  (!h.previous_reopened || back(date) <= back(h.previous_date));
  return previous ? h.previous : -1;
}

void Model::snap_session_record(Filing& f) {
  unsigned ahead = (f.date - date_) & 0xFFFF;
  if (f.cls == kGtd && ahead != 0 && ahead < 0x8000) {
    place(f);
    return;
  }
  bool open_bucket = false;
  int target = snap_target(f.session, f.date, open_bucket);
  open_add(f.id);
  if (open_bucket) {
    buckets_[f.session][f.seq] = f.id;
    f.state = kBucket;
    return;
  }
  snap_due_.push_back(f.id);
  if (target < 0) {
    f.state = kOverdue;
    f.lost = true;
    return;
  }
  CloseList& list = closes_[target];
  if (list.finished) {
    list.started = list.finished = false;
    close_head_ = std::min(close_head_, size_t(target));
  }
  f.close_list = target;
  list.members.push_back(f.id);
  f.state = kCloseList;
}

uint32_t Model::match_overdue(const Request& q, const std::string& who, uint64_t cycle) {
  if (!overdue_phase_) mismatch(who + " has the overdue bit set, but no snapshot record can be overdue now");
  if (!overdue_list_) mismatch(who + " has the overdue bit set, but the pool had no list left at SNAP_BEGIN");
  for (size_t i = overdue_pos_; i < snap_due_.size(); ++i) {
    Filing& f = filings_[snap_due_[i]];
    // A DAY or GTD record whose list still waits was filed back into it
    bool live = f.state == kOverdue || (f.cls == kTime && f.state == kWheel);
    bool same = f.handle == q.handle && f.gen == q.gen && f.cls == q.cls &&
                (f.cls == kTime  ? time_key_ok(f.tick, q.key, cycle)
                 : f.cls == kDay ? q.key == f.session
                                 : q.key == f.date);
    if (!(live && same)) {
      if (f.state == kOverdue && !f.ghost)
        mismatch(format("%s overtook the lost order %s on the overdue list", who.c_str(), describe(f.id).c_str()));
      continue;
    }
    overdue_pos_ = i + 1;
    if (f.state == kWheel) unplace(f);
    else open_remove(f.id);
    f.lost = true;
    ++overdue_sent_;
    return f.id;
  }
  mismatch("unexpected " + who + ": no due snapshot record left to match it" + skipped_note(q.handle, q.gen));
}

// The fault loses the rest of exactly one list, so the overdue records of
// orders the block held must all come ahead of every record that went back
// on the list of its tick.
// rise is the cycle in which the first request behind the overdue list was
// committed, and every overdue list is back in the pool by then.
void Model::end_overdue_phase(const std::string& who, uint64_t rise) {
  overdue_phase_ = false;
  for (OverdueHold& hold : overdue_holds_) {
    hold.back_from = std::min(hold.back_from, rise);
    hold.back_by = std::min(hold.back_by, rise);
  }
  std::pair<uint64_t, uint64_t> last_time{0, 0};
  bool any_time = false;
  for (size_t i = 0; i < snap_due_.size(); ++i) {
    Filing& f = filings_[snap_due_[i]];
    if (f.state == kOverdue && f.ghost) {
      skip(f, 0);
      continue;
    }
    if (f.state == kOverdue)
      mismatch(format("lost order %s not requested with the overdue bit before %s", describe(f.id).c_str(),
                      who.c_str()));
    if (!f.lost || f.cls != kTime || !wiped_filing(records_[f.event].event)) continue;
    last_time = std::max(last_time, std::make_pair(f.tick, f.seq));
    any_time = true;
  }
  for (uint32_t id : snap_due_) {
    Filing& f = filings_[id];
    if (f.lost || f.cls != kTime || f.state != kWheel) continue;
    if (any_time && std::make_pair(f.tick, f.seq) < last_time)
      mismatch(format("%s went back on its due list, but a later order of the wheel was sent as overdue",
                      describe(id).c_str()));
  }
  snap_due_.clear();
  overdue_pos_ = 0;
}

// Lists due after the same slot go in stream order, because every CLOSE
// waiting for a tick issued before cur reached it and every late one after
bool Model::close_before(size_t first, size_t second) const {
  const CloseList& a = closes_[first];
  const CloseList& b = closes_[second];
  return a.hi < b.lo || (a.hi == b.lo && first < second);
}

void Model::advance_close_head() {
  while (close_head_ < closes_.size() && closes_[close_head_].finished) ++close_head_;
}

void Model::do_close(unsigned session, uint64_t close_tick, uint64_t cycle) {
  CloseList list;
  list.bucket = session;
  list.cycle = cycle;
  list.close_tick = close_tick;
  list.cur_lo = cur_lo_;
  list.cur_hi = cur_ceiling(cycle + params_.latency_max - 1);
  list.lo = std::max(close_tick, list.cur_lo);
  list.hi = std::max(close_tick, list.cur_hi);
  list.deferred = fault_;
  int index = int(closes_.size());
  for (auto& entry : buckets_[session]) {
    Filing& f = filings_[entry.second];
    f.state = kCloseList;
    f.close_list = index;
    list.members.push_back(f.id);
  }
  buckets_[session].clear();
  open_[session] = false;
  if (list.members.empty()) {
    list.started = list.finished = true;
    list.finished_cycle = cycle + params_.latency_max;
  }
  closes_.push_back(std::move(list));
  history_[session].current_close = index;
}

void Model::do_roll(unsigned date, unsigned session) {
  for (int k = 0; k < params_.sessions; ++k) {
    if (open_[k]) continue;
    BucketHistory& h = history_[k];
    h.previous = h.current_close;
    h.previous_reopened = h.reopened;
    h.previous_date = h.reopen_date;
    h.reopened = true;
    h.reopen_date = date;
    h.current_close = -1;
  }
  date_ = date;
  roll_bucket_ = int(session);
  auto it = date_lists_.find(date);
  if (it != date_lists_.end()) {
    for (auto& entry : it->second) {
      Filing& f = filings_[entry.second];
      f.state = kBucket;
      f.session = session;
      buckets_[session][f.seq] = f.id;
    }
    date_lists_.erase(it);
  }
  open_.assign(params_.sessions, true);
}

// Requests

bool Model::optional(const Filing& f, uint64_t cycle) const {
  if (f.ghost || f.kept_unless >= 0) return true;
  if (f.maybe && records_[f.event].possible != kEffect) return true;
  if (f.repop) return !f.repop_sure;
  if (f.cond_on >= 0) {
    const Filing& p = filings_[f.cond_on];
    if (p.state == kSent) return true;
    if ((p.state == kWheel || p.state == kCloseList) && p.ghost && cycle <= p.deadline) return true;
  }
  return false;
}

void Model::record_drop(const Filing& f) {
  // Whether the block had taken the order off its list yet is not visible,
  // so a drop only raises the upper bound.
  if (f.ghost) ++dropped_hi_;
}

void Model::skip(Filing& f, uint64_t cycle) {
  (void)cycle;
  if (f.state == kWheel) unplace(f);
  else open_remove(f.id);
  f.state = kSkipped;
  record_drop(f);
}

void Model::finish_close(CloseList& list, uint64_t cycle, const char* why) {
  for (; list.pos < list.members.size(); ++list.pos) {
    Filing& f = filings_[list.members[list.pos]];
    if (f.state != kCloseList) continue;
    if (!optional(f, cycle))
      mismatch(format("%s: CLOSE list of bucket %u (CLOSE at cycle %lu) still owes %s", why,
                      list.bucket, (unsigned long)list.cycle, describe(f.id).c_str()));
    skip(f, cycle);
  }
  list.started = list.finished = true;
  list.finished_cycle = cycle;
}

void Model::check_wheel_before(uint64_t tick, uint64_t seq, uint64_t cycle, const std::string& who) {
  while (!wheel_.empty()) {
    auto it = wheel_.begin();
    if (it->first >= std::make_pair(tick, seq)) break;
    Filing& f = filings_[it->second];
    if (!optional(f, cycle))
      mismatch(format("missing request for %s before %s", describe(f.id).c_str(), who.c_str()));
    skip(f, cycle);
  }
}

void Model::settle_closes_before_time(uint64_t tick, uint64_t cycle, const std::string& who) {
  advance_close_head();
  for (size_t k = close_head_; k < closes_.size(); ++k) {
    CloseList& list = closes_[k];
    if (list.finished) continue;
    if (list.started)
      finish_close(list, cycle, ("TIME request " + who).c_str());
    else if (tick > list.hi)
      finish_close(list, cycle, format("tick %lu beyond the CLOSE list's place (after tick %lu at the latest)",
                                       (unsigned long)tick, (unsigned long)list.hi).c_str());
  }
  advance_close_head();
}

std::string Model::skipped_note(unsigned handle, unsigned gen) const {
  for (auto it = filings_.rbegin(); it != filings_.rend(); ++it) {
    if (it->handle != handle || it->gen != gen) continue;
    if (it->state == kSkipped) return " (" + describe(it->id) + " was passed over by a later request)";
    if (it->state == kRemoved) return " (" + describe(it->id) + " was removed)";
    return "";
  }
  return "";
}

uint32_t Model::on_request(uint64_t data, uint64_t cycle, uint64_t rise_cycle) {
  Request q = Request::decode(data);
  std::string who = format("request h=%u g=%u class=%u key=%u", q.handle, q.gen, q.cls, q.key);
  // A request whose TVALID rose before the fault stays offered through the
  // clearing until the book takes it, which it does before SNAP_BEGIN
  if (fault_ && (rise_cycle > fault_cycle_ || snapshot_))
    mismatch(who + format(" rose at cycle %lu in FAULT (seen at cycle %lu)", (unsigned long)rise_cycle,
                          (unsigned long)fault_cycle_));
  if (q.overdue) {
    uint32_t id = match_overdue(q, who, cycle);
    Filing& f = filings_[id];
    f.state = kSent;
    f.sent_cycle = cycle;
    // The overdue list retires with the commit of its last request, and
    // POOL counts it again one cycle later
    if (overdue_hold_ >= 0 && !overdue_owed()) {
      OverdueHold& hold = overdue_holds_[size_t(overdue_hold_)];
      hold.back_from = std::min(hold.back_from, rise_cycle + 1);
      bool open = false;
      for (uint32_t other : snap_due_) open = open || filings_[other].state == kOverdue;
      if (!open) hold.back_by = std::min(hold.back_by, rise_cycle + 1);
    }
    return id;
  }
  if (overdue_phase_ && !fault_) end_overdue_phase(who, rise_cycle);

  int64_t match = -1;
  for (uint32_t id : open_filings_[q.handle]) {
    const Filing& f = filings_[id];
    if (f.gen != q.gen || f.cls != q.cls) continue;
    if (f.state != kWheel && f.state != kCloseList) continue;
    bool key_ok = f.cls == kTime  ? time_key_ok(f.tick, q.key, cycle)
                  : f.cls == kDay ? q.key == f.session
                                  : q.key == f.date;
    if (!key_ok) continue;
    if (match < 0 || (f.ghost && rise_cycle <= f.deadline)) match = id;
  }
  if (match < 0) mismatch("unexpected " + who + skipped_note(q.handle, q.gen));

  Filing& f = filings_[match];
  if (f.ghost && rise_cycle > f.deadline) {
    const EventRecord& r = records_[f.race_event];
    mismatch(format("%s rose %lu cycles after %s (ev#%lu), window is %d", who.c_str(),
                    (unsigned long)(rise_cycle - r.cycle), r.event.text().c_str(),
                    (unsigned long)r.index, params_.request_window));
  }
  if (f.first_request >= 0) {
    const Filing& first = filings_[f.first_request];
    if (first.state == kSent || (first.reply_cycle != kNever && rise_cycle <= first.reply_cycle))
      mismatch(format("%s rose at cycle %lu while the request for %s sent at cycle %lu was not yet answered",
                      who.c_str(), (unsigned long)rise_cycle, describe(first.id).c_str(),
                      (unsigned long)first.sent_cycle));
  }

  if (f.state == kWheel) {
    if (f.tick > cur_hi(cycle))
      mismatch(format("%s for tick %lu before time_ns reached it (tick %lu)", who.c_str(),
                      (unsigned long)f.tick, (unsigned long)cur_hi(cycle)));
    settle_closes_before_time(f.tick, cycle, who);
    check_wheel_before(f.tick, f.seq, cycle, who);
    unplace(f);
    last_time_tick_ = std::max(last_time_tick_, f.tick);
    last_time_sent_ = std::max(last_time_sent_, std::make_pair(f.tick, f.seq));
    if (f.tick > cur_lo_) {
      cur_lo_ = f.tick;
      cur_lo_cycle_ = cycle;
    }
  } else {
    // A list being drained, or surely due ahead of this one, is done
    size_t index = size_t(f.close_list);
    advance_close_head();
    for (size_t k = close_head_; k < closes_.size(); ++k) {
      CloseList& other = closes_[k];
      if (k == index || other.finished) continue;
      if (other.started || close_before(k, index)) finish_close(other, cycle, ("later CLOSE list " + who).c_str());
    }
    advance_close_head();
    CloseList& list = closes_[index];
    if (!list.started) {
      if (list.lo > cur_hi(cycle) || (list.deferred && fault_))
        mismatch(format("%s: CLOSE list of bucket %u is not due before tick %lu, time_ns gives tick %lu",
                        who.c_str(), list.bucket, (unsigned long)list.lo, (unsigned long)cur_hi(cycle)));
      check_wheel_before(list.lo + 1, 0, cycle, who + " of a CLOSE list");
      if (last_time_tick_ > list.hi)
        mismatch(format("%s: CLOSE list of bucket %u (T_c %lu) sent after tick %lu, but it is due after "
                        "tick %lu at the latest",
                        who.c_str(), list.bucket, (unsigned long)list.close_tick,
                        (unsigned long)last_time_tick_, (unsigned long)list.hi));
      list.started = true;
    }
    for (; list.pos < list.members.size(); ++list.pos) {
      Filing& m = filings_[list.members[list.pos]];
      if (m.id == f.id) break;
      if (m.state != kCloseList) continue;
      if (!optional(m, cycle))
        mismatch(format("%s overtook %s in the CLOSE list of bucket %u", who.c_str(),
                        describe(m.id).c_str(), list.bucket));
      skip(m, cycle);
    }
    ++list.pos;
    open_remove(f.id);
    if (list.pos >= list.members.size()) {
      // The pool list goes back once the last request is committed
      list.finished = true;
      list.finished_cycle = rise_cycle;
    }
  }

  f.state = kSent;
  f.sent_cycle = cycle;
  last_request_cycle_ = cycle;
  if (f.repop) records_[f.event].possible = kEffect;
  if (f.maybe) {
    EventRecord& r = records_[f.event];
    if (r.logged) mismatch(who + " for an event that was also logged as rejected");
    decide(r, true);
  }
  // The order was requested where it was, so the AMEND near cur was ELAPSED
  if (f.kept_unless >= 0) decide(records_[size_t(f.kept_unless)], false);
  return f.id;
}

void Model::resolve_race(uint64_t event_index, uint64_t reply_cycle) {
  EventRecord& r = records_[event_index];
  if (!(r.possible & kEffect)) return;
  if (reply_cycle < r.cycle + params_.latency_min)
    r.possible = kStale;
  else if (reply_cycle <= r.cycle + params_.latency_max)
    r.possible = kEffect | kStale;
}

// The refiled order is surely off its list at the accept only when its
// tick was reached, nothing was due ahead of it and the block has been idle
// for longer than the first-request time of a tick since then. Behind a
// long or slow drain it can still be linked, and then the UNLINK that
// follows the accept removes it.
bool Model::surely_popped(const Filing& next, uint64_t cycle) const {
  const uint64_t quiet = uint64_t(params_.latency_max);
  if (fault_ || next.tick > cur_lo_ || records_[next.event].possible != kEffect) return false;
  if (cycle < cur_lo_cycle_ + quiet || cycle < last_request_cycle_ + quiet || cycle < last_event_cycle_ + quiet)
    return false;
  for (const auto& entry : wheel_) {
    if (entry.first >= std::make_pair(next.tick, next.seq)) break;
    if (!optional(filings_[entry.second], cycle)) return false;
  }
  for (size_t k = close_head_; k < closes_.size(); ++k)
    if (!closes_[k].finished && closes_[k].lo <= next.tick) return false;
  return true;
}

// An AMEND moved the order while its first request was out and the first
// reply is an accept. A new tick the block may have reached is requested
// again if the block had taken the order off its list by then, and a tick
// it cannot have reached is dropped with the order.
void Model::settle_repop(Filing& next, uint64_t cycle) {
  if (next.state == kWheel && next.tick <= cur_hi(cycle + params_.latency_max)) {
    next.repop = true;
    next.repop_sure = surely_popped(next, cycle);
    next.cond_on = -1;
    repop_of_handle_[next.handle] = next.id;
    return;
  }
  // A CLOSE list is already due, so the block may have taken the order off
  // it before the accept came, and then it is requested once more.
  if (next.state == kCloseList) {
    next.repop = true;
    next.repop_sure = false;
    next.cond_on = -1;
    repop_of_handle_[next.handle] = next.id;
    return;
  }
  if (next.state == kWheel || next.state == kBucket || next.state == kDateList) {
    unplace(next);
    next.state = kRemoved;
  }
}

void Model::on_reply(uint32_t id, bool accept, uint64_t cycle) {
  close_request(id, accept, cycle);
  if (accept) reopen_inserts(id, cycle);
}

void Model::close_request(uint32_t id, bool accept, uint64_t cycle) {
  Filing& f = filings_.at(id);
  if (f.state != kSent) mismatch("model: reply for a filing that was not sent: " + describe(id));
  f.reply_cycle = cycle;
  int64_t live = live_[f.handle];
  if (accept) {
    f.state = kAccepted;
    if (live == int64_t(id)) {
      live_[f.handle] = -1;
      return;
    }
    // The order is gone from the accept on. Each CANCEL, FILL or AMEND of it
    // since the request is stale unless its operation issued ahead of the
    // reply, and whatever the last AMEND filed is removed after the accept.
    for (uint64_t index = f.race_event; index != kNever;) {
      resolve_race(index, cycle);
      const EventRecord& r = records_[index];
      if (r.event.opcode() != kAmend || r.filing < 0) break;
      index = filings_[r.filing].removed_by;
    }
    if (live >= 0 && filings_[live].gen == f.gen) {
      settle_repop(filings_[live], cycle);
      live_[f.handle] = -1;
    }
    return;
  }
  // Every event up to the reply's cycle has been applied, so the stale-reject
  // only closes the request and takes out an order that nothing refiled
  f.state = kRejectedDone;
  if (live == int64_t(id)) live_[f.handle] = -1;
  if (live >= 0 && filings_[live].cond_on == int64_t(id)) filings_[live].cond_on = -1;
}

void Model::on_log_entry(uint64_t index, unsigned code, uint32_t info, uint32_t order) {
  if (index >= records_.size())
    mismatch(format("error log entry for event index %lu, only %lu events taken", (unsigned long)index,
                    (unsigned long)records_.size()));
  EventRecord& r = records_[index];
  std::string what = format("error log entry ev#%lu (%s) code %u %s", (unsigned long)index,
                            r.event.text().c_str(), code, error_name(code));
  if (r.logged) mismatch(what + " logged twice");
  if (!(r.possible & kRejected)) mismatch(what + ", but the model expects it to be accepted");
  if (code != r.code)
    mismatch(what + format(", expected %u %s", r.code, error_name(r.code)));
  if (!(info & 1u << 31) || (info & 0x60F0C800u))
    mismatch(what + format(": ERRLOG_INFO 0x%08x has the valid bit clear or a reserved bit set", info));

  // A FRAMING entry carries the fields of the first beat it dropped, which
  // the record keeps as its beat 0
  const Event& e = r.event;
  unsigned opcode = (info >> 16) & 0xF, cls = (info >> 12) & 3, session = (info >> 8) & 7,
           gen = info & 0xFF, date = order >> 16, handle = order & 0xFFFF;
  if (opcode != e.opcode() || cls != e.cls() || session != e.session() || gen != e.gen() ||
      date != e.date() || handle != e.handle())
    mismatch(what + format(": fields opc=%u class=%u s=%u g=%u d=%u h=%u differ from the event", opcode,
                           cls, session, gen, date, handle));

  // Entries found in one place are written in event order
  if (r.log_chain == kChainQueue || r.log_chain == kChainLive) {
    int64_t& last = last_logged_[r.log_chain];
    if (last >= 0 && int64_t(index) < last)
      mismatch(what + format(" read after the entry of the younger ev#%ld found in the same place", (long)last));
    last = int64_t(index);
  }
  r.logged = true;
  // An undecided event was not counted when it was taken, and its entry
  // holds a place until it is popped
  if (r.possible != kRejected) {
    undo_effect(r);
    for (LogState& state : log_states_) state.level = std::min(state.level + 1, uint64_t(params_.errlog_depth));
    log_merge();
  }
  r.possible = kRejected;
}

void Model::final_check(uint64_t cycle) {
  if (overdue_phase_) end_overdue_phase("the end of the test", cycle);
  // The test ends on a quiet block whose due lists have all retired
  if (!fault_ && !snapshot_)
    for (OverdueHold& hold : overdue_holds_) {
      hold.back_from = std::min(hold.back_from, cycle);
      hold.back_by = std::min(hold.back_by, cycle);
    }
  for (CloseList& list : closes_)
    if (!list.finished) finish_close(list, cycle, "end of test");
  close_head_ = closes_.size();
  while (!wheel_.empty()) {
    auto it = wheel_.begin();
    Filing& f = filings_[it->second];
    if (f.tick > cur_lo_) break;
    const EventRecord& r = records_[f.event];
    if (f.maybe && undecided(r) && !r.logged)
      mismatch(std::string(opcode_name(r.event.opcode())) + " " + describe(f.id) +
               " was neither requested nor logged as rejected");
    if (!optional(f, cycle)) mismatch("due order never requested: " + describe(f.id));
    skip(f, cycle);
  }
  for (auto& f : filings_) {
    if (f.state == kSent) mismatch("request never answered: " + describe(f.id));
    EventRecord& r = records_[f.event];
    if (f.maybe && undecided(r) && !r.logged) {
      if (f.state == kSkipped || f.state == kRemoved)
        mismatch(std::string(opcode_name(r.event.opcode())) + " " + describe(f.id) +
                 " was neither requested nor logged as rejected");
      decide(r, true);
    }
    if (f.ghost && (f.state == kWheel || f.state == kCloseList)) skip(f, cycle);
  }
  for (auto& r : records_)
    if ((r.possible & kRejected) && r.possible != kRejected && !r.logged) r.possible &= ~kRejected;
  for (auto& r : records_)
    if (r.possible == kRejected && !r.logged && r.epoch == epoch_ && errlog_lost(kNever).hi == 0)
      mismatch("rejected event never logged: ev#" + std::to_string(r.index) + " " + r.event.text() + " " +
               error_name(r.code));
}

CounterView Model::counters() const {
  CounterView view;
  auto add = [](Counter& counter, uint8_t possible, uint8_t bit) {
    if (possible == bit) ++counter.lo;
    if (possible & bit) ++counter.hi;
  };
  for (const auto& r : records_) {
    if (r.epoch != epoch_) continue;
    ++view.total_indices;
    add(view.events, r.possible, kEffect);
    add(view.rejected, r.possible, kRejected);
    add(view.stale, r.possible, kStale);
  }
  view.dropped.lo = 0;
  view.dropped.hi = dropped_hi_;
  return view;
}

}  // namespace mg
