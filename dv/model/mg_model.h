// Mineola-GTD transaction-level reference model
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

namespace mg {

constexpr uint64_t kNsPerTick = 1000000;
constexpr uint64_t kNever = ~0ull;

struct Params {
  int node_aw = 16;
  int wheel_bits = 26;
  int sessions = 8;
  int dates = 32;
  int window = 32;
  int pool = 64;
  int errlog_depth = 16;
  int latency_min = 4;
  int latency_max = 64;
  int request_window = 72;
  // Error log check windows after the event's last beat
  int log_early = 15;
  int log_late = 72;
  int live_log_early = 20;
  int live_log_late = 77;

  uint64_t horizon() const { return 1ull << wheel_bits; }
  int bound_lists() const { return sessions + dates; }
};

// The design disagrees with the model.
struct Mismatch : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// The stimulus left the model unable to predict the outcome.
struct StimulusError : std::runtime_error {
  using std::runtime_error::runtime_error;
};

enum Opcode : unsigned {
  kInsert = 1, kCancel = 2, kFill = 3, kAmend = 4, kClose = 5, kRoll = 6,
  kSnapBegin = 7, kSnapOrder = 8, kSnapEnd = 9
};

enum OrderClass : unsigned { kTime = 0, kDay = 1, kGtd = 2 };

enum ErrCode : unsigned {
  kErrNone = 0, kErrFraming = 1, kErrOpcode = 2, kErrNotEnabled = 3,
  kErrElapsed = 4, kErrPastHorizon = 5, kErrHandleLive = 6, kErrHandleRange = 7,
  kErrClass = 8, kErrSessionClosed = 9, kErrDateRange = 10, kErrCloseClosed = 11,
  kErrRollDate = 12, kErrRollOpen = 13, kErrRollPool = 14, kErrSnapMisplaced = 15,
  kErrRecovering = 16
};

const char* opcode_name(unsigned opcode);
const char* error_name(unsigned code);

inline uint64_t tick_of_expiry(uint64_t ns) {
  return ns / kNsPerTick + (ns % kNsPerTick ? 1 : 0);
}

// time_ns as driven, one value per cycle
class Timeline {
 public:
  void push(uint64_t ns);
  void restart(uint64_t cycle);
  uint64_t size() const { return ns_.size(); }
  uint64_t ns_at(uint64_t cycle) const;
  uint64_t max_tick_by(uint64_t cycle) const;
  uint64_t crossing(uint64_t tick) const;

 private:
  std::vector<uint64_t> ns_;
  std::vector<uint64_t> max_tick_;
  uint64_t epoch_ = 0;
};

struct Event {
  uint64_t beat0 = 0;
  uint64_t beat1 = 0;
  bool framing = false;

  unsigned opcode() const { return beat0 & 0xF; }
  unsigned cls() const { return (beat0 >> 4) & 0x3; }
  unsigned handle() const { return (beat0 >> 8) & 0xFFFF; }
  unsigned gen() const { return (beat0 >> 24) & 0xFF; }
  unsigned session() const { return (beat0 >> 32) & 0x7; }
  unsigned date() const { return (beat0 >> 40) & 0xFFFF; }
  uint64_t expiry() const { return beat1; }
  uint64_t close_tick() const { return tick_of_expiry(beat1); }
  std::string text() const;

  static Event order(unsigned opcode, unsigned handle, unsigned gen, unsigned cls,
                     uint64_t expiry_ns, unsigned session, unsigned date);
  static Event time_order(unsigned opcode, unsigned handle, unsigned gen, uint64_t expiry_ns);
  static Event day_order(unsigned opcode, unsigned handle, unsigned gen, unsigned session);
  static Event gtd_order(unsigned opcode, unsigned handle, unsigned gen, unsigned date);
  static Event remove(unsigned opcode, unsigned handle, unsigned gen);
  static Event close(unsigned session, uint64_t close_ns = 0);
  static Event roll(unsigned date, unsigned session);
  static Event raw(uint64_t beat0, uint64_t beat1 = 0);
};

enum KindBit : uint8_t { kEffect = 1, kRejected = 2, kStale = 4 };

struct EventRecord {
  uint64_t index = 0;
  uint64_t cycle = 0;
  Event event;
  uint8_t possible = 0;
  unsigned code = 0;
  uint32_t epoch = 0;
  bool logged = false;
  int64_t filing = -1;
  // Log chain of a sure rejection, -1 otherwise
  int log_chain = -1;
};

struct Request {
  unsigned tag, cls, overdue, handle, gen;
  uint32_t key;
  static Request decode(uint64_t data);
};

struct Counter {
  uint64_t lo = 0, hi = 0;
  bool contains(uint64_t value) const { return value >= lo && value <= hi; }
  std::string text() const;
};

struct CounterView {
  Counter events, rejected, stale, dropped;
  uint64_t total_indices = 0;
};

class Model {
 public:
  explicit Model(const Params& params = Params());

  Timeline& timeline() { return timeline_; }
  const Timeline& timeline() const { return timeline_; }
  const Params& params() const { return params_; }

  void reset(uint64_t cycle);
  void set_enable(bool on, uint64_t cycle);
  void write_date(unsigned date);
  void clear_counters();
  void note_cur_at_least(uint64_t tick, uint64_t cycle);
  // hit is the event whose operation met the uncorrectable word, when the
  // test knows it. That event is rejected with RECOVERING and logged.
  void enter_fault(uint64_t cycle, int64_t hit = -1);
  bool fault() const { return fault_; }
  // Returns whether the write starts a rebuild. Outside FAULT, and once a
  // rebuild is under way, REBUILD_REQ changes nothing.
  bool rebuild_request(uint64_t cycle);
  void rebuild_ready(uint64_t cycle);
  bool clearing() const { return clearing_; }
  bool snapshot() const { return snapshot_; }
  bool overdue_pending() const { return overdue_phase_; }
  uint64_t snapshot_due() const { return snap_due_.size(); }
  uint64_t overdue_sent() const { return overdue_sent_; }
  bool overdue_list() const { return overdue_list_; }
  // TIME key of a request for tick, sent with cur at cur
  uint64_t time_key(uint64_t tick, uint64_t cur) const;

  const EventRecord* on_beat(uint64_t data, bool last, uint64_t cycle);
  bool beat_pending() const { return parse_ != kExpectBeat0; }

  // Returns the filing id the request was matched to. rise_cycle is the
  // cycle its TVALID rose, which is when the request was committed.
  uint32_t on_request(uint64_t data, uint64_t cycle, uint64_t rise_cycle);
  void on_reply(uint32_t filing, bool accept, uint64_t cycle);
  void on_log_entry(uint64_t index, unsigned code, uint32_t info, uint32_t order);

  void final_check(uint64_t cycle);
  CounterView counters() const;
  uint64_t expected_pool() const;
  // POOL as a read sampling in the given cycle sees it. on_port is the
  // request whose TVALID is high, which is committed already.
  Counter pool(uint64_t cycle, const Request* on_port = nullptr) const;
  // Due lists not yet retired (LEVELS 15:8). on_port is the request whose
  // TVALID is high, which is committed although the model has not matched it.
  Counter due_lists(uint64_t cycle, const Request* on_port) const;
  unsigned buckets_open_mask() const;
  unsigned date() const { return date_; }
  bool enabled() const { return enabled_; }
  uint64_t cur_lo() const { return cur_lo_; }
  uint64_t cur_hi(uint64_t cycle) const;
  // Error log as a register read sampling in the given cycle sees it
  Counter errlog_lost(uint64_t cycle) const;
  Counter log_level(uint64_t cycle) const;
  // The same once every entry written so far has been checked. Both throw
  // StimulusError when the log's timing leaves them open.
  uint64_t errlog_lost() const;
  uint64_t log_occupancy() const;
  // access is the first access cycle of the ERRLOG_POP write
  void log_popped(uint64_t access);
  uint64_t last_event_cycle() const { return last_event_cycle_; }
  uint64_t pending_time_orders() const { return wheel_.size(); }
  uint64_t events_seen() const { return index_; }
  const EventRecord& record(uint64_t index) const { return records_.at(index); }

  bool handle_live(unsigned handle) const { return live_[handle] >= 0; }
  bool handle_uncertain(unsigned handle) const;
  bool bucket_open(unsigned session) const { return open_[session]; }
  uint64_t undrained_closes() const;
  uint64_t waiting_closes() const;
  uint64_t last_close_tick() const;
  int closed_buckets() const;

  std::string describe(uint32_t filing) const;

 private:
  enum Parse { kExpectBeat0, kExpectBeat1, kDiscard };
  enum State : uint8_t {
    kWheel, kBucket, kDateList, kCloseList, kSent, kAccepted, kRejectedDone, kRemoved, kSkipped, kOverdue
  };

  struct Filing {
    uint32_t id = 0;
    unsigned handle = 0, gen = 0, cls = 0, session = 0, date = 0;
    uint64_t tick = 0;
    uint64_t seq = 0;
    uint64_t event = 0;
    State state = kWheel;
    int close_list = -1;
    bool ghost = false;
    uint64_t deadline = kNever;
    uint64_t race_event = kNever;
    uint64_t removed_by = kNever;
    bool maybe = false;
    int64_t cond_on = -1;
    int64_t first_request = -1;
    bool repop = false;
    bool repop_sure = false;
    uint64_t sent_cycle = 0;
    uint64_t reply_cycle = kNever;
    bool lost = false;
    // An AMEND near cur that may be ELAPSED keeps the order it moves until
    // it is decided (kept_unless on the old filing, replaces on the new one)
    int64_t kept_unless = -1;
    int64_t replaces = -1;
  };

  // A CLOSE waits until cur reaches its close tick, and one that finds cur
  // there already never waits. Its list is due right after the level 0 slot
  // of a tick in lo..hi, which is the close tick or, for a late CLOSE, cur
  // when it issued (cur_lo..cur_hi). Lists due after the same slot go in
  // stream order.
  struct CloseList {
    unsigned bucket = 0;
    uint64_t cycle = 0;
    uint64_t close_tick = 0;
    uint64_t cur_lo = 0, cur_hi = 0;
    uint64_t lo = 0, hi = 0;
    bool deferred = false;
    std::vector<uint32_t> members;
    size_t pos = 0;
    bool started = false;
    bool finished = false;
    uint64_t finished_cycle = 0;
  };

  struct Check {
    unsigned code = 0;
    bool ambiguous = false;
  };

  // Entries go into one chain per place they are found in, and each chain
  // is written in event order: codes decided at the head of the skid queue,
  // HANDLE_LIVE from the list pipeline and the event that met an
  // uncorrectable word.
  enum LogChain { kChainQueue, kChainLive, kChainHit, kChains };
  struct LogEntry {
    uint64_t index = 0;
    uint64_t early = 0, late = 0;
  };
  // One way the checks may have fallen against the pops so far
  struct LogState {
    uint64_t level = 0;
    uint64_t lost_lo = 0, lost_hi = 0;
    size_t checked[kChains] = {};
  };

  // A pool list out as the overdue list of a rebuild. POOL may count it
  // again from back_from on and surely does from back_by on.
  struct OverdueHold {
    bool queued = false;
    uint64_t back_from = kNever, back_by = kNever;
  };

  // An INSERT refused with HANDLE_LIVE, and the request whose accept frees
  // the handle. Its filing is linked if that accept comes before it issues.
  struct HeldInsert {
    uint64_t record = 0;
    uint32_t frees = 0;
    uint32_t filing = 0;
  };

  void process(const Event& event, uint64_t cycle, uint64_t index);
  Check check_rules(const Event& event, uint64_t cycle);
  Check check_time(uint64_t tick, uint64_t cycle);
  Check check_roll_pool(uint64_t cycle);
  void free_lists(uint64_t cycle, int64_t& lo, int64_t& hi) const;
  int snap_overdue_need(const Event& event) const;
  bool time_key_ok(uint64_t tick, uint32_t key, uint64_t cycle) const;
  void count_log_entry(const EventRecord& record, LogChain chain);
  void log_settle(uint64_t cycle);
  void log_merge();
  void log_bounds(uint64_t cycle, bool level, Counter& out) const;
  size_t overdue_owed() const;
  int overdue_state(const OverdueHold& hold, uint64_t cycle, const Request* on_port) const;
  void undo_effect(EventRecord& record);
  void decide(EventRecord& record, bool effect);
  void hold_insert(const EventRecord& record);
  void reopen_inserts(uint32_t frees, uint64_t cycle);
  void drop_log_entry(const EventRecord& record);
  void drop_repop(unsigned handle);
  bool may_be_due(const Filing& filing, uint64_t cycle) const;
  void amend_near_cur(EventRecord& record, uint32_t old_id);
  void close_request(uint32_t id, bool accept, uint64_t cycle);
  void apply(EventRecord& record);
  uint32_t new_filing(const Event& event, unsigned cls, uint64_t event_index);
  void place(Filing& filing);
  bool detach(Filing& filing, uint64_t cycle, uint64_t event_index);
  void unplace(Filing& filing);
  unsigned bucket_of(const Event& event) const;
  void do_close(unsigned session, uint64_t close_tick, uint64_t cycle);
  bool close_before(size_t first, size_t second) const;
  void advance_close_head();
  bool list_waiting(const CloseList& list) const;
  uint64_t cur_ceiling(uint64_t cycle) const;
  int snap_target(unsigned session, unsigned date, bool& open_bucket) const;
  void do_roll(unsigned date, unsigned session);
  void open_add(uint32_t id);
  void open_remove(uint32_t id);
  bool optional(const Filing& filing, uint64_t cycle) const;
  void skip(Filing& filing, uint64_t cycle);
  void finish_close(CloseList& list, uint64_t cycle, const char* why);
  void check_wheel_before(uint64_t tick, uint64_t seq, uint64_t cycle, const std::string& who);
  void settle_closes_before_time(uint64_t tick, uint64_t cycle, const std::string& who);
  void resolve_race(uint64_t event_index, uint64_t reply_cycle);
  void settle_repop(Filing& next, uint64_t cycle);
  bool surely_popped(const Filing& next, uint64_t cycle) const;
  void record_drop(const Filing& filing);
  void snap_begin(uint64_t cycle);
  void snap_order(EventRecord& record);
  void snap_session_record(Filing& filing);
  uint32_t match_overdue(const Request& request, const std::string& who, uint64_t cycle);
  const Filing* wiped_filing(const Event& event) const;
  bool snap_due(const Event& event) const;
  bool tick_list_may_wait(uint64_t tick) const;
  void end_overdue_phase(const std::string& who, uint64_t rise);
  std::string skipped_note(unsigned handle, unsigned gen) const;
  [[noreturn]] void mismatch(const std::string& text) const;

  Params params_;
  Timeline timeline_;

  Parse parse_ = kExpectBeat0;
  uint64_t pending_beat0_ = 0;
  uint64_t index_ = 0;
  uint32_t epoch_ = 0;
  std::vector<EventRecord> records_;
  EventRecord framing_scratch_;

  bool enabled_ = false;
  bool enabled_once_ = false;
  uint64_t enable_guard_until_ = 0;
  bool fault_ = false;
  bool rebuild_ready_ = false;
  bool snapshot_ = false;
  bool clearing_ = false;
  uint64_t fault_cycle_ = 0;
  bool fault_cur_known_ = false;
  uint64_t fault_cur_ = 0;
  std::pair<uint64_t, uint64_t> last_time_sent_{0, 0};
  std::vector<int64_t> wiped_;
  std::vector<uint32_t> snap_due_;
  size_t overdue_pos_ = 0;
  bool overdue_phase_ = false;
  uint64_t overdue_sent_ = 0;
  bool overdue_list_ = false;
  bool overdue_kept_ = false;
  bool snapshot_fault_ = false;
  int overdue_hold_ = -1;
  std::vector<OverdueHold> overdue_holds_;
  std::vector<uint64_t> due_ticks_;

  // Refiled orders that may be requested again, by handle
  std::map<unsigned, uint32_t> repop_of_handle_;
  // Refused INSERTs of the last 64 cycles, in event order
  std::deque<HeldInsert> held_inserts_;

  uint64_t cur_lo_ = 0;
  uint64_t cur_lo_cycle_ = 0;
  uint64_t last_request_cycle_ = 0;
  uint64_t last_time_tick_ = 0;
  uint64_t last_event_cycle_ = 0;

  unsigned date_ = 0;
  int roll_bucket_ = -1;

  // Per bucket: the date of the ROLL that last reopened it, the list it
  // held before that ROLL and that list's own reopening date
  struct BucketHistory {
    bool reopened = false;
    unsigned reopen_date = 0;
    int current_close = -1;
    int previous = -1;
    bool previous_reopened = false;
    unsigned previous_date = 0;
  };
  std::vector<BucketHistory> history_;
  std::vector<bool> open_;
  std::vector<int64_t> live_;
  std::vector<std::vector<uint32_t>> open_filings_;
  std::vector<Filing> filings_;
  uint64_t seq_ = 0;

  std::multimap<std::pair<uint64_t, uint64_t>, uint32_t> wheel_;
  std::vector<std::map<uint64_t, uint32_t>> buckets_;
  std::map<unsigned, std::map<uint64_t, uint32_t>> date_lists_;
  std::deque<CloseList> closes_;
  size_t close_head_ = 0;

  uint64_t dropped_hi_ = 0;
  std::vector<LogEntry> log_chains_[kChains];
  int64_t last_logged_[kChains] = {-1, -1, -1};
  std::vector<LogState> log_states_;
};

}  // namespace mg
