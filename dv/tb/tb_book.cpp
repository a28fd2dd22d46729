#include "tb_book.h"

#include <algorithm>

using mg::Event;

namespace tb {

void Book::reset() {
  orders_.clear();
  handles_.clear();
  slot_.clear();
  gens_.assign(1u << 16, 0);
  free_at_.assign(1u << 16, 0);
  free_.clear();
  // free handles below 2^node_aw
  for (unsigned h = 0; h < (1u << model_.params().node_aw); ++h) free_.push_back(h);
  replies_.clear();
  roll_session_.clear();
  held_.clear();
  last_due_ = 0;
  seq_ = 0;
}

bool Book::rests(unsigned handle, unsigned gen) const {
  auto it = orders_.find(handle);
  return it != orders_.end() && it->second.gen == gen;
}

const BookOrder* Book::find(unsigned handle) const {
  auto it = orders_.find(handle);
  return it == orders_.end() ? nullptr : &it->second;
}

void Book::add(unsigned handle, const BookOrder& order) {
  if (!orders_.count(handle)) {
    slot_[handle] = handles_.size();
    handles_.push_back(handle);
  }
  orders_[handle] = order;
  orders_[handle].seq = seq_++;
}

std::vector<std::pair<unsigned, BookOrder>> Book::snapshot() const {
  std::vector<std::pair<unsigned, BookOrder>> list(orders_.begin(), orders_.end());
  std::sort(list.begin(), list.end(), [](const auto& a, const auto& b) { return a.second.seq < b.second.seq; });
  return list;
}

// A DAY record carries the date it was filed on, and a GTD record at or
// before D the bucket that the ROLL of its date named
Event Book::snapshot_record(unsigned handle, const BookOrder& order) const {
  unsigned session = order.session;
  if (order.cls == mg::kGtd && ((model_.date() - order.date) & 0xFFFF) < 0x8000) {
    auto it = roll_session_.find(order.date);
    if (it != roll_session_.end()) session = it->second;
  }
  return Event::order(mg::kSnapOrder, handle, order.gen, order.cls, order.expiry, session, order.date);
}

void Book::on_event(const mg::EventRecord& record) {
  const Event& e = record.event;
  if (e.framing) return;
  unsigned op = e.opcode();
  if ((op == mg::kInsert || op == mg::kAmend) && e.cls() == mg::kDay && (record.possible & mg::kEffect)) {
    auto it = orders_.find(e.handle());
    if (it != orders_.end() && it->second.gen == e.gen() && it->second.cls == mg::kDay) it->second.date = model_.date();
  }
  if (op == mg::kRoll && record.possible == mg::kEffect) roll_session_[e.date()] = e.session();
}

void Book::remove(unsigned handle, uint64_t cycle) {
  auto it = slot_.find(handle);
  if (it == slot_.end()) return;
  size_t index = it->second;
  unsigned last = handles_.back();
  handles_[index] = last;
  slot_[last] = index;
  handles_.pop_back();
  slot_.erase(handle);
  orders_.erase(handle);
  free_at_[handle] = cycle + reuse_guard;
  free_.push_back(handle);
}

int Book::take_handle(uint64_t cycle, unsigned limit) {
  for (size_t tries = 0; tries < 4 && !free_.empty(); ++tries) {
    unsigned h = free_.front();
    if (free_at_[h] > cycle) return -1;
    free_.pop_front();
    if (h < limit && !orders_.count(h) && !model_.handle_live(h)) return int(h);
    free_.push_back(h);
  }
  return -1;
}

bool Book::on_request(unsigned tag, unsigned handle, unsigned gen, uint64_t cycle, uint64_t events_executed) {
  bool accept = rests(handle, gen);
  if (held_.erase(handle)) return accept;
  if (accept) remove(handle, cycle);
  uint32_t data = (tag & 31) | (accept ? 1u << 5 : 0) | (handle & 0xFFFF) << 8 | (gen & 0xFF) << 24;
  unsigned span = timing.latency_max - timing.latency_min;
  uint64_t latency = timing.latency_min + (span ? rng_() % (span + 1) : 0);
  uint64_t due = cycle + latency;
  if (!timing.shuffled) {
    due = std::max(due, last_due_ + 1);
    last_due_ = due;
  }
  replies_.push_back({due, data, events_executed});
  return accept;
}

bool Book::reply_due(uint64_t cycle, uint64_t events_taken, uint32_t& data) {
  if (replies_.empty()) return false;
  auto best = replies_.begin();
  if (timing.shuffled) {
    for (auto it = replies_.begin(); it != replies_.end(); ++it)
      if (it->due < best->due) best = it;
  }
  if (best->due > cycle || best->after_events > events_taken) return false;
  data = best->data;
  replies_.erase(best);
  return true;
}

Event Book::insert(unsigned handle, BookOrder order) {
  order.gen = next_gen(handle);
  add(handle, order);
  return Event::order(mg::kInsert, handle, order.gen, order.cls, order.expiry, order.session, order.date);
}

Event Book::insert_time(unsigned handle, uint64_t expiry, uint64_t cycle) {
  (void)cycle;
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry;
  return insert(handle, order);
}

Event Book::insert_day(unsigned handle, unsigned session, uint64_t cycle) {
  (void)cycle;
  BookOrder order;
  order.cls = mg::kDay;
  order.session = session;
  return insert(handle, order);
}

Event Book::insert_gtd(unsigned handle, unsigned date, uint64_t cycle) {
  (void)cycle;
  BookOrder order;
  order.cls = mg::kGtd;
  order.date = date & 0xFFFF;
  return insert(handle, order);
}

Event Book::cancel(unsigned handle, bool fill, uint64_t cycle) {
  unsigned gen = orders_.count(handle) ? orders_[handle].gen : gens_[handle];
  remove(handle, cycle);
  return Event::remove(fill ? mg::kFill : mg::kCancel, handle, gen);
}

Event Book::amend(unsigned handle, const BookOrder& to) {
  BookOrder order = to;
  order.gen = orders_.count(handle) ? orders_[handle].gen : gens_[handle];
  add(handle, order);
  return Event::order(mg::kAmend, handle, order.gen, order.cls, order.expiry, order.session, order.date);
}

uint64_t Book::pick_ahead(const TrafficMix& mix) {
  uint64_t span = mix.ahead_max - mix.ahead_min;
  return mix.ahead_min + (span ? rng_() % (span + 1) : 0);
}

BookOrder Book::random_order(const TrafficMix& mix, uint64_t horizon_cycle, bool& ok) {
  BookOrder order;
  ok = true;
  unsigned total = mix.time + mix.day + mix.gtd;
  unsigned pick = total ? unsigned(rng_() % total) : 0;
  if (pick >= mix.time && pick < mix.time + mix.day) {
    std::vector<unsigned> open;
    for (unsigned k = 0; k < buckets(); ++k)
      if (model_.bucket_open(k)) open.push_back(k);
    if (!open.empty()) {
      order.cls = mg::kDay;
      order.session = open[rng_() % open.size()];
      return order;
    }
  } else if (pick >= mix.time + mix.day) {
    order.cls = mg::kGtd;
    order.date = (model_.date() + 1 + rng_() % 32) & 0xFFFF;
    return order;
  }
  // Keep TIME orders clear of the near-cur window so the outcome is fixed
  uint64_t tick = model_.cur_hi(horizon_cycle) + pick_ahead(mix);
  order.cls = mg::kTime;
  order.expiry = (tick - 1) * mg::kNsPerTick + 1 + rng_() % mg::kNsPerTick;
  return order;
}

Event Book::bad_event(const TrafficMix& mix, uint64_t cycle, uint64_t horizon_cycle) {
  (void)mix;
  unsigned handle = rng_() & 0xFFFF;
  unsigned gen = rng_() & 0xFF;
  std::vector<unsigned> closed, open;
  for (unsigned k = 0; k < buckets(); ++k) (model_.bucket_open(k) ? open : closed).push_back(k);
  switch (rng_() % 11) {
    case 0:
      return Event::raw((rng_() & ~0xFull) | (rng_() % 2 ? 0 : 10 + rng_() % 6), rng_());
    case 1:
      return Event::order(mg::kInsert, handle, gen, 3, rng_(), rng_() % 8, rng_() & 0xFFFF);
    case 2:
      return Event::time_order(mg::kInsert, handle, gen, model_.cur_lo() * mg::kNsPerTick);
    case 3: {
      uint64_t tick = model_.cur_hi(horizon_cycle) + model_.params().horizon() + rng_() % 1000;
      return Event::time_order(mg::kInsert, handle, gen, tick * mg::kNsPerTick);
    }
    case 4:
      if (!closed.empty()) return Event::day_order(mg::kInsert, handle, gen, closed[rng_() % closed.size()]);
      return Event::raw(mg::kSnapEnd);
    case 5:
      return Event::gtd_order(mg::kInsert, handle, gen, (model_.date() + 33 + rng_() % 65503) & 0xFFFF);
    case 6:
      // HANDLE_LIVE only on a TIME order that cur cannot reach before the
      // INSERT takes effect. A due order may already be off its list, and
      // the contract lets the book reuse its handle only after the accept.
      if (!handles_.empty()) {
        unsigned h = handles_[rng_() % handles_.size()];
        const BookOrder& order = orders_[h];
        bool ahead = order.cls == mg::kTime && mg::tick_of_expiry(order.expiry) > model_.cur_hi(horizon_cycle) + 1;
        if (ahead && model_.handle_live(h) && !model_.handle_uncertain(h))
          return Event::gtd_order(mg::kInsert, h, gen, (model_.date() + 1) & 0xFFFF);
      }
      return Event::raw(mg::kSnapBegin);
    case 7:
      if (!closed.empty()) return Event::close(closed[rng_() % closed.size()]);
      return Event::roll((model_.date() + 2) & 0xFFFF, 0);
    case 8:
      return Event::roll((model_.date() + 2 + rng_() % 100) & 0xFFFF, rng_() % buckets());
    case 9:
      if (!open.empty()) return Event::roll((model_.date() + 1) & 0xFFFF, open[rng_() % open.size()]);
      return Event::raw(mg::kSnapOrder);
    default:
      if (!handles_.empty()) {
        unsigned h = handles_[rng_() % handles_.size()];
        if (!model_.handle_uncertain(h))
          return Event::time_order(mg::kAmend, h, orders_[h].gen, model_.cur_lo() * mg::kNsPerTick);
      }
      return Event::raw(0);
  }
  (void)cycle;
}

bool Book::generate(const TrafficMix& mix, uint64_t cycle, uint64_t horizon_cycle, Event& out) {
  unsigned weights[] = {mix.insert, mix.cancel, mix.fill, mix.amend, mix.close, mix.roll, mix.bad, mix.stale};
  unsigned total = 0;
  for (unsigned w : weights) total += w;
  if (!total) return false;
  unsigned pick = unsigned(rng_() % total);
  int action = 0;
  while (pick >= weights[action]) pick -= weights[action++];

  if (action == 0 && resting() >= mix.resting_target) action = 1 + int(rng_() % 3);
  if (action >= 1 && action <= 3 && handles_.empty()) action = 0;

  auto pick_resting = [&](unsigned& handle) {
    for (int tries = 0; tries < 4; ++tries) {
      handle = handles_[rng_() % handles_.size()];
      if (handle < mix.handle_count && !model_.handle_uncertain(handle)) return true;
    }
    return false;
  };

  switch (action) {
    case 0: {
      int handle = take_handle(cycle, mix.handle_count);
      if (handle < 0) return false;
      bool ok;
      out = insert(unsigned(handle), random_order(mix, horizon_cycle, ok));
      return true;
    }
    case 1:
    case 2: {
      unsigned handle;
      if (!pick_resting(handle)) return false;
      out = cancel(handle, action == 2, cycle);
      return true;
    }
    case 3: {
      unsigned handle;
      if (!pick_resting(handle)) return false;
      bool ok;
      BookOrder order = random_order(mix, horizon_cycle, ok);
      out = amend(handle, order);
      return true;
    }
    case 4: {
      if (model_.undrained_closes() >= 12) return false;
      // No more waiting closes than buckets, so every CLOSE, a late one
      // included, is held back while that many wait. The count can only fall
      // before this event is taken, because the next one is generated after
      // that.
      if (model_.waiting_closes() >= buckets()) return false;
      std::vector<unsigned> open;
      for (unsigned k = 0; k < buckets(); ++k)
        if (model_.bucket_open(k)) open.push_back(k);
      if (open.empty()) return false;
      uint64_t close_ns = 0;
      if (mix.close_ahead && rng_() % 100 < mix.close_ahead && model_.waiting_closes() < 6) {
        uint64_t tick = model_.cur_hi(horizon_cycle) + pick_ahead(mix);
        close_ns = (tick - 1) * mg::kNsPerTick + 1 + rng_() % mg::kNsPerTick;
      }
      out = Event::close(open[rng_() % open.size()], close_ns);
      return true;
    }
    case 5: {
      if (model_.undrained_closes() >= 12) return false;
      std::vector<unsigned> closed;
      for (unsigned k = 0; k < buckets(); ++k)
        if (!model_.bucket_open(k)) closed.push_back(k);
      if (closed.empty()) return false;
      out = Event::roll((model_.date() + 1) & 0xFFFF, closed[rng_() % closed.size()]);
      return true;
    }
    case 6:
      out = bad_event(mix, cycle, horizon_cycle);
      return true;
    default: {
      unsigned handle = rng_() & 0xFFFF;
      if (model_.handle_uncertain(handle)) return false;
      const BookOrder* order = find(handle);
      unsigned gen = order ? (order->gen + 1 + rng_() % 255) & 0xFF : rng_() & 0xFF;
      if (!order && model_.handle_live(handle)) return false;
      out = Event::remove(rng_() % 2 ? mg::kCancel : mg::kFill, handle, gen);
      return true;
    }
  }
}

}  // namespace tb
