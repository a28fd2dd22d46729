// Book model and random book traffic
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "mg_model.h"

namespace tb {

struct BookOrder {
  unsigned gen = 0;
  unsigned cls = 0;
  uint64_t expiry = 0;
  unsigned session = 0;
  unsigned date = 0;
  uint64_t seq = 0;
};

struct ReplyTiming {
  unsigned latency_min = 2;
  unsigned latency_max = 2;
  bool shuffled = false;
};

struct PendingReply {
  uint64_t due = 0;
  uint32_t data = 0;
  uint64_t after_events = 0;
};

struct TrafficMix {
  unsigned insert = 40, cancel = 15, fill = 10, amend = 20, close = 0, roll = 0, bad = 0, stale = 2;
  unsigned time = 70, day = 20, gtd = 10;
  // share of CLOSE events, in percent, whose close tick is ahead of cur
  unsigned close_ahead = 0;
  uint64_t ahead_min = 2, ahead_max = 400;
  size_t resting_target = 800;
  unsigned handle_count = 1u << 16;
  size_t bucket_limit = 200;
};

class Book {
 public:
  Book(mg::Model& model, std::mt19937_64& rng) : model_(model), rng_(rng) { reset(); }

  void reset();
  bool rests(unsigned handle, unsigned gen) const;
  void add(unsigned handle, const BookOrder& order);
  void remove(unsigned handle, uint64_t cycle);
  size_t resting() const { return handles_.size(); }
  const BookOrder* find(unsigned handle) const;
  unsigned next_gen(unsigned handle) { return gens_[handle] = (gens_[handle] + 1) & 0xFF; }
  int take_handle(uint64_t cycle, unsigned limit);
  // Resting orders in insertion order, an amend counting as a new insert
  std::vector<std::pair<unsigned, BookOrder>> snapshot() const;
  mg::Event snapshot_record(unsigned handle, const BookOrder& order) const;
  // Dates DAY orders and notes the bucket each ROLL named, for the snapshot
  void on_event(const mg::EventRecord& record);

  // Request arrival decides the verdict. The reply waits for the last beat
  // of every event the book had executed by then.
  bool on_request(unsigned tag, unsigned handle, unsigned gen, uint64_t cycle, uint64_t events_executed);
  void inject(uint32_t data, uint64_t due) { replies_.push_back({due, data}); }
  // The next request for the handle gets no reply, the test sends its own
  void hold(unsigned handle) { held_.insert(handle); }
  bool reply_due(uint64_t cycle, uint64_t events_taken, uint32_t& data);
  size_t replies_pending() const { return replies_.size(); }
  void drop_replies() { replies_.clear(); }

  // Book actions, executed here first and returned as events.
  bool generate(const TrafficMix& mix, uint64_t cycle, uint64_t horizon_cycle, mg::Event& out);
  mg::Event insert_time(unsigned handle, uint64_t expiry, uint64_t cycle);
  mg::Event insert_day(unsigned handle, unsigned session, uint64_t cycle);
  mg::Event insert_gtd(unsigned handle, unsigned date, uint64_t cycle);
  mg::Event cancel(unsigned handle, bool fill, uint64_t cycle);
  mg::Event amend(unsigned handle, const BookOrder& to);

  ReplyTiming timing;
  uint64_t reuse_guard = 2000;

 private:
  mg::Event insert(unsigned handle, BookOrder order);
  uint64_t pick_ahead(const TrafficMix& mix);
  BookOrder random_order(const TrafficMix& mix, uint64_t horizon_cycle, bool& ok);
  mg::Event bad_event(const TrafficMix& mix, uint64_t cycle, uint64_t horizon_cycle);
  unsigned buckets() const { return unsigned(model_.params().sessions); }

  mg::Model& model_;
  std::mt19937_64& rng_;
  std::unordered_map<unsigned, BookOrder> orders_;
  std::vector<unsigned> handles_;
  std::unordered_map<unsigned, size_t> slot_;
  std::vector<unsigned> gens_;
  std::vector<uint64_t> free_at_;
  std::deque<unsigned> free_;
  std::deque<PendingReply> replies_;
  std::unordered_map<unsigned, unsigned> roll_session_;
  std::unordered_set<unsigned> held_;
  uint64_t last_due_ = 0;
  uint64_t seq_ = 0;
};

}  // namespace tb
