#include "tb_env.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>

#include <cstdlib>

#include "Vmg_sweeper.h"
#include "Vmg_sweeper___024root.h"
#include "verilated.h"

#if VM_TRACE
#include "verilated_fst_c.h"
#else
class VerilatedFstC {};
#endif

using mg::Event;
using mg::EventRecord;

namespace tb {

std::string format(const char* fmt, ...) {
  char buffer[768];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

namespace {

const char* reg_name(uint32_t addr) {
  switch (addr) {
    case MG_GTD_ID: return "ID";
    case MG_GTD_VERSION: return "VERSION";
    case MG_GTD_CTRL: return "CTRL";
    case MG_GTD_STATUS: return "STATUS";
    case MG_GTD_IRQ_STATUS: return "IRQ_STATUS";
    case MG_GTD_IRQ_ENABLE: return "IRQ_ENABLE";
    case MG_GTD_CUR_TICK_LO: return "CUR_TICK_LO";
    case MG_GTD_CUR_TICK_HI: return "CUR_TICK_HI";
    case MG_GTD_NOW_TICK_LO: return "NOW_TICK_LO";
    case MG_GTD_NOW_TICK_HI: return "NOW_TICK_HI";
    case MG_GTD_DATE: return "DATE";
    case MG_GTD_BUCKETS: return "BUCKETS";
    case MG_GTD_SCRUB_INTERVAL: return "SCRUB_INTERVAL";
    case MG_GTD_POOL: return "POOL";
    case MG_GTD_FAULT_INFO: return "FAULT_INFO";
    case MG_GTD_LEVELS: return "LEVELS";
    case MG_GTD_CNT_EVENTS: return "CNT_EVENTS";
    case MG_GTD_CNT_REJECTED: return "CNT_REJECTED";
    case MG_GTD_CNT_STALE: return "CNT_STALE";
    case MG_GTD_CNT_REQUESTS: return "CNT_REQUESTS";
    case MG_GTD_CNT_ACCEPTS: return "CNT_ACCEPTS";
    case MG_GTD_CNT_STALE_REJECTS: return "CNT_STALE_REJECTS";
    case MG_GTD_CNT_PROTOCOL: return "CNT_PROTOCOL";
    case MG_GTD_CNT_CORRECTED: return "CNT_CORRECTED";
    case MG_GTD_CNT_UNCORRECTABLE: return "CNT_UNCORRECTABLE";
    case MG_GTD_CNT_DROPPED: return "CNT_DROPPED";
    case MG_GTD_CNT_SCRUB_LISTS: return "CNT_SCRUB_LISTS";
    case MG_GTD_CNT_SCRUB_MISMATCH: return "CNT_SCRUB_MISMATCH";
    case MG_GTD_CNT_ERRLOG_LOST: return "CNT_ERRLOG_LOST";
    case MG_GTD_SKID_HIGH_WATER: return "SKID_HIGH_WATER";
    case MG_GTD_ERRLOG_LEVEL: return "ERRLOG_LEVEL";
    case MG_GTD_ERRLOG_INFO: return "ERRLOG_INFO";
    case MG_GTD_ERRLOG_ORDER: return "ERRLOG_ORDER";
    case MG_GTD_ERRLOG_INDEX: return "ERRLOG_INDEX";
    case MG_GTD_ERRLOG_POP: return "ERRLOG_POP";
    default: return "unmapped";
  }
}

}  // namespace

void History::add(uint64_t cycle, const std::string& text) {
  lines_.push_back(format("%10" PRIu64 "  ", cycle) + text);
  if (lines_.size() > 20) lines_.pop_front();
}

void History::print() const {
  std::printf("-- last %zu on %s\n", lines_.size(), name_);
  for (const auto& line : lines_) std::printf("   %s\n", line.c_str());
}

namespace {

// Sizes of the build, from the parameters of its node store (tb_root.vlt)
#define MG_STORE_PARAM(name) int(Vmg_sweeper___024root::mg_sweeper__DOT__u_node_store__DOT__##name)

mg::Params model_params(const Options& options) {
  mg::Params params;
  params.node_aw = std::min(options.node_aw, MG_STORE_PARAM(NODE_AW));
  params.wheel_bits =
      MG_STORE_PARAM(L0_BITS) + MG_STORE_PARAM(L1_BITS) + MG_STORE_PARAM(L2_BITS) + MG_STORE_PARAM(L3_BITS);
  params.sessions = 1 << MG_STORE_PARAM(SESS_BITS);
  params.dates = 1 << MG_STORE_PARAM(DATE_BITS);
  params.window = 1 << MG_STORE_PARAM(WIN_BITS);
  params.pool = 1 << MG_STORE_PARAM(POOL_BITS);
  return params;
}

#undef MG_STORE_PARAM

}  // namespace

Env::Env(const Options& opts) : options(opts), rng(opts.seed), model(model_params(opts)), book(model, rng) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  // A failed checker assertion ends the test through Fail, so the history is printed
  context_->fatalOnError(false);
  context_->randSeed(int(opts.seed & 0x7FFFFFFF));
  context_->commandArgs(opts.argc, opts.argv);
  if (opts.trace) context_->traceEverOn(true);
  dut_ = std::make_unique<Vmg_sweeper>(context_.get(), "dut");
  if (opts.twin) twin_ = std::make_unique<Vmg_sweeper>(context_.get(), "twin");
  // Waveforms need a build with TRACE=1
  if (opts.trace) {
#if VM_TRACE
    const char* dir = std::getenv("MG_TRACE_DIR");
    trace_ = std::make_unique<VerilatedFstC>();
    dut_->trace(trace_.get(), 99);
    std::string path = format("%s/%s_%" PRIu64 ".fst", dir ? dir : ".", opts.test.c_str(), opts.seed);
    trace_->open(path.c_str());
#else
    throw Fail("this build has no waveform support, rebuild with TRACE=1");
#endif
  }
  // Start time well clear of tick 0 and off a page boundary
  time_next_ns_ = (1000000 + (rng() % 4000000)) * mg::kNsPerTick + 123456;
  commit_time();
  model.reset(0);
  // Power-up: the reset input falls before the first clock edge, so every
  // asynchronously reset flop, the checkers' included, starts from reset.
  for (Vmg_sweeper* d : {dut_.get(), twin_.get()}) {
    if (!d) continue;
    d->clk = 0;
    d->rst_n = 1;
    d->eval();
  }
  apply_inputs();
  dut_->clk = 0;
  dut_->eval();
  if (twin_) twin_->eval();
}

Env::~Env() {
#if VM_TRACE
  if (trace_) trace_->close();
#endif
  dut_->final();
  if (twin_) twin_->final();
}

void Env::commit_time() {
  auto& timeline = model.timeline();
  while (timeline.size() < cycle_ + kLookahead) {
    timeline.push(time_next_ns_);
    time_next_ns_ += time_rate_;
  }
}

uint64_t Env::set_time_rate(uint64_t ns_per_cycle) {
  time_rate_ = ns_per_cycle;
  return model.timeline().size();
}

uint64_t Env::jump_time(uint64_t ns) {
  time_next_ns_ = ns;
  return model.timeline().size();
}

void Env::set_twin_skew(int64_t ns, int64_t cycles) {
  if (!twin_) throw Fail("a time skew needs the twin instance");
  skewed_ = true;
  twin_skew_ns_ = ns;
  twin_skew_cycles_ = cycles;
}

void Env::apply_inputs() {
  uint64_t ns = model.timeline().ns_at(cycle_);
  for (Vmg_sweeper* d : {dut_.get(), twin_.get()}) {
    if (!d) continue;
    d->rst_n = rst_n_;
    d->time_ns = ns;
    if (d == twin_.get() && skewed_) {
      int64_t at = std::max<int64_t>(0, int64_t(cycle_) - twin_skew_cycles_);
      d->time_ns = uint64_t(int64_t(model.timeline().ns_at(uint64_t(at))) + twin_skew_ns_);
    }
    d->s_evt_tvalid = evt_valid_;
    d->s_evt_tdata = evt_beat_.data;
    d->s_evt_tlast = evt_beat_.last;
    d->m_exp_tready = exp_ready_;
    d->s_rsp_tvalid = rsp_valid_;
    d->s_rsp_tdata = rsp_data_;
    d->apb_psel = psel_;
    d->apb_penable = penable_;
    d->apb_pwrite = pwrite_;
    d->apb_paddr = paddr_;
    d->apb_pwdata = pwdata_;
  }
}

void Env::compare_twin() {
  const Vmg_sweeper& a = *dut_;
  const Vmg_sweeper& b = *twin_;
  const char* port = nullptr;
  if (a.s_evt_tready != b.s_evt_tready) port = "s_evt_tready";
  else if (a.m_exp_tvalid != b.m_exp_tvalid) port = "m_exp_tvalid";
  else if (a.m_exp_tvalid && a.m_exp_tdata != b.m_exp_tdata) port = "m_exp_tdata";
  else if (a.m_exp_tlast != b.m_exp_tlast) port = "m_exp_tlast";
  else if (a.s_rsp_tready != b.s_rsp_tready) port = "s_rsp_tready";
  else if (a.apb_prdata != b.apb_prdata) port = "apb_prdata";
  else if (a.apb_pready != b.apb_pready) port = "apb_pready";
  else if (a.apb_pslverr != b.apb_pslverr) port = "apb_pslverr";
  else if (a.irq != b.irq) port = "irq";
  if (port) throw Fail(format("twin instances differ on %s at cycle %" PRIu64, port, cycle_));
}

void Env::step() {
  apply_inputs();
  dut_->clk = 0;
  dut_->eval();
  if (twin_) {
    twin_->clk = 0;
    twin_->eval();
  }
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_);
#endif
  sample();
  context_->time(2 * cycle_ + 1);
  dut_->clk = 1;
  dut_->eval();
  if (twin_) {
    twin_->clk = 1;
    twin_->eval();
  }
#if VM_TRACE
  if (trace_) trace_->dump(2 * cycle_ + 1);
#endif
  ++cycle_;
  if (context_->gotError()) throw Fail(format("checker assertion failed at cycle %" PRIu64, cycle_ - 1));
  if (options.max_cycles && cycle_ >= options.max_cycles)
    throw Fail(format("watchdog: %" PRIu64 " cycles", cycle_));
  commit_time();
  drive();
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Env::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) throw Fail(format("timeout after %" PRIu64 " cycles waiting for %s", limit, what.c_str()));
    step();
  }
}

void Env::sample() {
  Vmg_sweeper& d = *dut_;
  // Flops take the asynchronous reset at the first edge, so the twins agree from then on.
  // A twin on skewed time is compared by its request stream only.
  if (twin_ && !skewed_ && (rst_n_ || cycle_ >= reset_cycle_ + 2)) compare_twin();
  if (!rst_n_) return;
  if (twin_ && skewed_) {
    if ((evt_valid_ && d.s_evt_tready && !twin_->s_evt_tready) || (rsp_valid_ && d.s_rsp_tready && !twin_->s_rsp_tready))
      throw Fail(format("the twin on skewed time did not take a beat at cycle %" PRIu64, cycle_));
    if (twin_->m_exp_tvalid && exp_ready_) twin_requests_.push_back(twin_->m_exp_tdata);
  }

  // s_rsp. An accept wins over an event in the same cycle, and a
  // stale-reject waits for every event up to its own cycle.
  if (init_seen_ && !d.s_rsp_tready) throw Fail(format("s_rsp_tready low at cycle %" PRIu64, cycle_));
  bool rsp_taken = rsp_valid_ && d.s_rsp_tready;
  auto take_reply = [&]() {
    unsigned tag = rsp_data_ & 31, handle = (rsp_data_ >> 8) & 0xFFFF, gen = rsp_data_ >> 24;
    bool accept = rsp_data_ & MG_GTD_RSP_ACCEPT;
    Outstanding& o = window_[tag];
    bool matches = o.busy && o.handle == handle && o.gen == gen;
    rsp_history_.add(cycle_, format("tag=%u %s h=%u g=%u%s", tag, accept ? "accept" : "stale", handle, gen,
                                    matches ? "" : " (protocol error)"));
    if (!matches && abandoned_[tag]) {
      abandoned_[tag] = false;
    } else if (!matches) {
      ++protocol_errors;
    } else {
      o.busy = false;
      ++(accept ? accepts : stale_rejects);
      model.on_reply(o.filing, accept, cycle_);
    }
    rsp_valid_ = false;
    if (on_reply) on_reply(cycle_, rsp_data_);
  };
  if (rsp_taken && (rsp_data_ & MG_GTD_RSP_ACCEPT)) {
    take_reply();
    rsp_taken = false;
  }

  // s_evt
  bool evt_ready = d.s_evt_tready;
  if (on_evt_cycle) on_evt_cycle(cycle_, evt_valid_, evt_ready, evt_beat_.last);
  if (evt_ready) init_seen_ = true;
  if (init_seen_ && !evt_ready) {
    ++evt_ready_low_after_init;
    throw Fail(format("s_evt_tready low at cycle %" PRIu64 " after initialization", cycle_));
  }
  if (evt_valid_ && evt_ready) {
    if (evt_beat_.last) ++events_taken_;
    const EventRecord* record = model.on_beat(evt_beat_.data, evt_beat_.last, cycle_);
    std::string text = format("beat %016" PRIx64 " last=%d", evt_beat_.data, evt_beat_.last);
    if (record) {
      const char* outcome = record->possible == mg::kEffect     ? "ok"
                            : record->possible == mg::kStale    ? "stale"
                            : record->possible == mg::kRejected ? mg::error_name(record->code)
                                                                : "either";
      text += format("  ev#%" PRIu64 " %s -> %s", record->index, record->event.text().c_str(), outcome);
      if (record->possible == (mg::kEffect | mg::kRejected)) text += std::string("/") + mg::error_name(record->code);
    }
    evt_history_.add(cycle_, text);
    evt_valid_ = false;
    // SNAP_BEGIN abandons every request in flight, and late replies are dropped
    if (record && record->event.opcode() == mg::kSnapBegin && record->possible == mg::kEffect)
      for (unsigned tag = 0; tag < 32; ++tag)
        if (window_[tag].busy) {
          window_[tag].busy = false;
          abandoned_[tag] = true;
        }
    if (record) book.on_event(*record);
    if (record && on_event) on_event(cycle_, *record);
  }
  if (rsp_taken) take_reply();

  // m_exp
  bool exp_valid = d.m_exp_tvalid;
  uint64_t exp_data = d.m_exp_tdata;
  if (exp_hold_ && (!exp_valid || exp_data != exp_hold_data_))
    throw Fail(format("m_exp TVALID or TDATA changed before the handshake at cycle %" PRIu64, cycle_));
  if (exp_valid && !exp_hold_) exp_rise_ = cycle_;
  exp_hold_ = false;
  if (exp_valid && exp_ready_) {
    mg::Request q = mg::Request::decode(exp_data);
    exp_history_.add(cycle_, format("tag=%u class=%u od=%u h=%u g=%u key=%u rose %" PRIu64, q.tag, q.cls, q.overdue,
                                    q.handle, q.gen, q.key, exp_rise_));
    if (!d.m_exp_tlast) throw Fail("m_exp_tlast is 0");
    if (q.tag != requests_sent % 32)
      throw Fail(format("request tag %u, expected %" PRIu64 " (send order)", q.tag, requests_sent % 32));
    if (outstanding() >= unsigned(model.params().window))
      throw Fail(
          format("request with %u requests outstanding in a window of %d", outstanding(), model.params().window));
    if (window_[q.tag].busy) throw Fail(format("request reuses outstanding tag %u", q.tag));
    if (twin_) dut_requests_.push_back(exp_data);
    uint32_t filing = model.on_request(exp_data, cycle_, exp_rise_);
    window_[q.tag] = Outstanding{true, filing, q.handle, q.gen, cycle_};
    abandoned_[q.tag] = false;
    ++requests_sent;
    book.on_request(q.tag, q.handle, q.gen, cycle_, events_enqueued_);
    if (on_request) on_request(cycle_, q, filing);
  } else if (exp_valid) {
    exp_hold_ = true;
    exp_hold_data_ = exp_data;
  }

  // APB access phase, which ends with pready
  if (psel_ && penable_ && !apb_done_ && d.apb_pready) {
    apb_done_ = true;
    apb_rdata_ = d.apb_prdata;
    last_slverr_ = d.apb_pslverr;
    if (!pwrite_ && paddr_ == MG_GTD_IRQ_STATUS && bool(d.irq) != bool(apb_rdata_ & irq_enable_))
      throw Fail(format("irq=%d with IRQ_STATUS=0x%x and IRQ_ENABLE=0x%x", int(d.irq), apb_rdata_, irq_enable_));
  }

  // book traffic, decided after this cycle's events took effect in the model
  if (traffic_on_ && init_seen_ && !evt_valid_ && beats_.empty() && cycle_ + 1 >= next_event_at_) {
    Event e;
    for (int tries = 0; tries < 8; ++tries)
      if (book.generate(mix, cycle_, committed_cycle(), e)) {
        send(e);
        break;
      }
  }
}

void Env::drive() {
  if (!evt_valid_ && !beats_.empty()) {
    const Beat& b = beats_.front();
    if (!b.first || cycle_ >= next_event_at_) {
      evt_beat_ = b;
      beats_.pop_front();
      evt_valid_ = true;
      if (b.first) {
        unsigned span = gap_max_ - gap_min_;
        next_event_at_ = cycle_ + gap_min_ + (span ? rng() % (span + 1) : 0);
      }
    }
  }
  switch (grant_) {
    case Grant::kAlways: exp_ready_ = true; break;
    case Grant::kHalf: exp_ready_ = (cycle_ & 1) == 0; break;
    case Grant::kRandom: exp_ready_ = double(rng() % 1000000) < grant_probability_ * 1e6; break;
    case Grant::kOff: exp_ready_ = false; break;
  }
  if (!rsp_valid_ && rst_n_) {
    uint32_t data;
    if (book.reply_due(cycle_, events_taken_, data)) {
      rsp_valid_ = true;
      rsp_data_ = data;
    }
  }
}

// Registers

// Setup, then access until pready, with the next transfer free to start in the
// following cycle
void Env::transfer(bool write, uint32_t addr, uint32_t value) {
  psel_ = true;
  penable_ = false;
  pwrite_ = write;
  paddr_ = addr;
  pwdata_ = value;
  step();

  penable_ = true;
  apb_done_ = false;
  apb_access_at_ = cycle_;
  for (unsigned cycles = 0; !apb_done_; ++cycles) {
    if (cycles > kApbWaitLimit)
      throw Fail(format("apb_pready low for %u access cycles at cycle %" PRIu64, cycles, cycle_));
    step();
  }
  psel_ = penable_ = pwrite_ = false;
}

Env::ApbOutputs Env::drive_apb(bool select, bool enable, bool write, uint32_t addr, uint32_t data) {
  psel_ = select;
  penable_ = enable;
  pwrite_ = write;
  paddr_ = addr;
  pwdata_ = data;
  apply_inputs();
  dut_->eval();
  return {uint32_t(dut_->apb_prdata), bool(dut_->apb_pready), bool(dut_->apb_pslverr), bool(dut_->irq)};
}

void Env::release_apb() { psel_ = penable_ = pwrite_ = false; }

uint32_t Env::read(uint32_t addr) {
  transfer(false, addr, 0);
  apb_history_.add(apb_access_at_, format("read  %-18s = 0x%08x%s", reg_name(addr), apb_rdata_,
                                          last_slverr_ ? " slverr" : ""));
  return apb_rdata_;
}

void Env::write(uint32_t addr, uint32_t value) {
  transfer(true, addr, value);
  uint64_t at = apb_access_at_;
  apb_history_.add(at, format("write %-18s = 0x%08x%s", reg_name(addr), value, last_slverr_ ? " slverr" : ""));
  if (addr == MG_GTD_CTRL) {
    if (value & MG_GTD_CTRL_COUNTER_CLEAR) {
      model.clear_counters();
      requests_sent_epoch_ = requests_sent;
      accepts = stale_rejects = protocol_errors = 0;
      requests_cleared_ = true;
    }
    model.set_enable(value & MG_GTD_CTRL_ENABLE, at);
  } else if (addr == MG_GTD_DATE) {
    model.write_date(value & 0xFFFF);
  } else if (addr == MG_GTD_IRQ_ENABLE) {
    irq_enable_ = value & 0x7F;
  } else if (addr == MG_GTD_ERRLOG_POP) {
    model.log_popped(at);
  }
}

uint64_t Env::read_cur_tick() {
  uint64_t lo = read(MG_GTD_CUR_TICK_LO);
  uint64_t hi = read(MG_GTD_CUR_TICK_HI);
  uint64_t lo2 = read(MG_GTD_CUR_TICK_LO);
  if (lo2 < lo) hi = read(MG_GTD_CUR_TICK_HI);
  uint64_t cur = (hi & kTickHighMask) << 32 | lo2;
  if (model.enabled()) model.note_cur_at_least(cur, apb_access_at_);
  return cur;
}

// Events

void Env::send(const Event& event) {
  beats_.push_back({event.beat0, false, true});
  beats_.push_back({event.beat1, true, false});
  ++events_enqueued_;
}

void Env::send_beat(uint64_t data, bool last) {
  beats_.push_back({data, last, true});
  if (last) ++events_enqueued_;
}

void Env::set_event_gap(unsigned min_cycles, unsigned max_cycles) {
  gap_min_ = std::max(2u, min_cycles);
  gap_max_ = std::max(gap_min_, max_cycles);
}

void Env::wait_events_sent(uint64_t limit) {
  wait_until([&] { return events_queued() == 0; }, limit, "the event queue to drain");
}

void Env::set_grant(Grant mode, double probability) {
  grant_ = mode;
  grant_probability_ = probability;
}

void Env::inject_reply(uint32_t data, uint64_t delay) { book.inject(data, cycle_ + delay); }

unsigned Env::ram_width(Ram ram) {
  switch (ram) {
    case Ram::kNext:
    case Ram::kPrev: return 22;
    case Ram::kInfo: return 55;
    default: return 57;
  }
}

unsigned Env::ram_depth(Ram ram) { return ram == Ram::kSlots ? 512 : 65536; }

uint64_t Env::peek(Ram ram, unsigned addr) const {
  auto* root = dut_->rootp;
  switch (ram) {
    case Ram::kNext: return root->mg_sweeper__DOT__u_node_store__DOT__u_next_ram__DOT__mem[addr];
    case Ram::kPrev: return root->mg_sweeper__DOT__u_node_store__DOT__u_prev_ram__DOT__mem[addr];
    case Ram::kInfo: return root->mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem[addr];
    default: return root->mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem[addr];
  }
}

void Env::poke(Ram ram, unsigned addr, uint64_t value) {
  auto* root = dut_->rootp;
  value &= (1ull << ram_width(ram)) - 1;
  switch (ram) {
    case Ram::kNext: root->mg_sweeper__DOT__u_node_store__DOT__u_next_ram__DOT__mem[addr] = uint32_t(value); break;
    case Ram::kPrev: root->mg_sweeper__DOT__u_node_store__DOT__u_prev_ram__DOT__mem[addr] = uint32_t(value); break;
    case Ram::kInfo: root->mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem[addr] = value; break;
    default: root->mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem[addr] = value; break;
  }
  errors_injected = true;
}

unsigned Env::outstanding() const {
  unsigned count = 0;
  for (const auto& o : window_) count += o.busy;
  return count;
}

// Lifecycle

void Env::reset_dut(unsigned cycles) {
  rst_n_ = false;
  reset_cycle_ = cycle_;
  evt_valid_ = false;
  beats_.clear();
  events_enqueued_ = events_taken_ = 0;
  rsp_valid_ = false;
  book.reset();
  for (auto& o : window_) o = Outstanding();
  for (bool& a : abandoned_) a = false;
  init_seen_ = false;
  exp_hold_ = false;
  irq_enable_ = 0;
  requests_sent = accepts = stale_rejects = protocol_errors = 0;
  requests_sent_epoch_ = 0;
  model.reset(cycle_);
  run(cycles);
  rst_n_ = true;
  model.reset(cycle_);
}

void Env::init() {
  reset_dut();
  wait_ready();
}

void Env::wait_ready() {
  wait_until([&] { return init_seen_; }, kInitLimit, "s_evt_tready after reset (initialization)");
  uint64_t ready_at = cycle_;
  uint32_t status = read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_INIT_DONE)) throw Fail(format("STATUS=0x%x without INIT_DONE after s_evt_tready", status));
  info(format("initialization took %" PRIu64 " cycles", ready_at));

  struct Expect {
    uint32_t addr, value;
  };
  const Expect resets[] = {
      {MG_GTD_ID, MG_GTD_ID_VALUE}, {MG_GTD_VERSION, MG_GTD_VERSION_VALUE}, {MG_GTD_CTRL, 0},
      {MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE}, {MG_GTD_IRQ_STATUS, 0}, {MG_GTD_IRQ_ENABLE, 0},
      {MG_GTD_DATE, 0}, {MG_GTD_BUCKETS, (1u << model.params().sessions) - 1}, {MG_GTD_SCRUB_INTERVAL, 64},
      {MG_GTD_POOL, uint32_t(model.params().pool - model.params().bound_lists())},
      {MG_GTD_FAULT_INFO, 0}, {MG_GTD_LEVELS, 0}, {MG_GTD_CNT_EVENTS, 0}, {MG_GTD_CNT_REJECTED, 0},
      {MG_GTD_CNT_STALE, 0}, {MG_GTD_CNT_REQUESTS, 0}, {MG_GTD_CNT_ACCEPTS, 0}, {MG_GTD_CNT_STALE_REJECTS, 0},
      {MG_GTD_CNT_PROTOCOL, 0}, {MG_GTD_CNT_CORRECTED, 0}, {MG_GTD_CNT_UNCORRECTABLE, 0},
      {MG_GTD_CNT_DROPPED, 0}, {MG_GTD_CNT_SCRUB_MISMATCH, 0}, {MG_GTD_CNT_ERRLOG_LOST, 0},
      {MG_GTD_SKID_HIGH_WATER, 0}, {MG_GTD_ERRLOG_LEVEL, 0}, {MG_GTD_ERRLOG_INFO, 0}};
  for (const auto& e : resets) {
    uint32_t value = read(e.addr);
    if (value != e.value)
      throw Fail(format("%s reads 0x%x after initialization, expected 0x%x", reg_name(e.addr), value, e.value));
  }
  uint64_t lo = read(MG_GTD_NOW_TICK_LO), hi = read(MG_GTD_NOW_TICK_HI);
  uint64_t now = (hi & kTickHighMask) << 32 | lo;
  uint64_t expect_hi = now_tick();
  uint64_t expect_lo = model.timeline().ns_at(cycle_ - 70) / mg::kNsPerTick;
  if (now < expect_lo || now > expect_hi)
    throw Fail(format("NOW_TICK %" PRIu64 " outside %" PRIu64 "..%" PRIu64 " after initialization", now, expect_lo,
                      expect_hi));
}

void Env::enable(bool on) {
  wait_events_sent();
  uint64_t quiet = model.last_event_cycle() + model.params().latency_max + 16;
  if (model.events_seen() && cycle_ < quiet) run(quiet - cycle_);
  write(MG_GTD_CTRL, on ? MG_GTD_CTRL_ENABLE : 0);
  run(16);
}

void Env::write_date(unsigned date) { write(MG_GTD_DATE, date & 0xFFFF); }

void Env::clear_counters() {
  quiesce();
  write(MG_GTD_CTRL, MG_GTD_CTRL_COUNTER_CLEAR | (model.enabled() ? MG_GTD_CTRL_ENABLE : 0));
}

std::vector<LogEntry> Env::drain_errlog() {
  std::vector<LogEntry> entries;
  for (int count = 0; count < 64; ++count) {
    uint32_t level = read(MG_GTD_ERRLOG_LEVEL) & 0x1F;
    if (!level) return entries;
    uint32_t info_word = read(MG_GTD_ERRLOG_INFO);
    if (!(info_word & MG_GTD_ERRLOG_VALID)) throw Fail(format("ERRLOG_LEVEL=%u but ERRLOG_INFO is not valid", level));
    uint32_t order = read(MG_GTD_ERRLOG_ORDER);
    uint32_t index = read(MG_GTD_ERRLOG_INDEX);
    model.on_log_entry(index, MG_GTD_ERRLOG_CODE(info_word), info_word, order);
    write(MG_GTD_ERRLOG_POP, 1);
    entries.push_back({index, MG_GTD_ERRLOG_CODE(info_word), info_word, order});
  }
  throw Fail("error log does not empty");
}

void Env::quiesce(uint64_t limit) {
  traffic(false);
  wait_events_sent();
  set_time_rate(0);
  if (grant_ == Grant::kOff) set_grant(Grant::kAlways);
  settle_time();
  uint64_t end = cycle_ + limit;
  uint64_t last_requests = requests_sent;
  unsigned calm = 0;
  while (calm < 2) {
    if (cycle_ >= end) throw Fail(format("no quiescence within %" PRIu64 " cycles", limit));
    run(400);
    bool idle = outstanding() == 0 && book.replies_pending() == 0 && !rsp_valid_ && requests_sent == last_requests;
    last_requests = requests_sent;
    if (!idle) {
      calm = 0;
      continue;
    }
    uint32_t status = read(MG_GTD_STATUS);
    uint32_t levels = read(MG_GTD_LEVELS);
    if ((status & MG_GTD_STATUS_CATCHING_UP) || MG_GTD_LEVELS_DUE(levels) || MG_GTD_LEVELS_WINDOW(levels) ||
        MG_GTD_LEVELS_SKID(levels)) {
      calm = 0;
      continue;
    }
    ++calm;
  }
  uint64_t cur = read_cur_tick();
  if (model.enabled() || model.events_seen()) {
    if (cur != now_tick())
      throw Fail(format("CUR_TICK %" PRIu64 " after catching up, time_ns gives %" PRIu64, cur, now_tick()));
    model.note_cur_at_least(cur, cycle_);
  }
  drain_errlog();
}

void Env::check_counters() {
  mg::CounterView view = model.counters();
  auto check_range = [&](uint32_t addr, const mg::Counter& expect) {
    uint32_t value = read(addr);
    if (!expect.contains(value))
      throw Fail(format("%s = %u, model expects %s", reg_name(addr), value, expect.text().c_str()));
    return uint64_t(value);
  };
  auto check_exact = [&](uint32_t addr, uint64_t expect) {
    uint32_t value = read(addr);
    if (value != uint32_t(expect))
      throw Fail(format("%s = %u, model expects %" PRIu64, reg_name(addr), value, expect));
  };
  // Read the three event counters together so a miss shows where the index went
  uint64_t events = read(MG_GTD_CNT_EVENTS);
  uint64_t rejected = read(MG_GTD_CNT_REJECTED);
  uint64_t stale = read(MG_GTD_CNT_STALE);
  if (!view.events.contains(events) || !view.rejected.contains(rejected) || !view.stale.contains(stale) ||
      events + rejected + stale != view.total_indices)
    throw Fail(format("CNT_EVENTS/REJECTED/STALE = %" PRIu64 "/%" PRIu64 "/%" PRIu64 ", model expects %s/%s/%s of %" PRIu64
                      " event indices",
                      events, rejected, stale, view.events.text().c_str(), view.rejected.text().c_str(),
                      view.stale.text().c_str(), view.total_indices));
  check_exact(MG_GTD_CNT_REQUESTS, requests_sent - requests_sent_epoch_);
  check_exact(MG_GTD_CNT_ACCEPTS, accepts);
  check_exact(MG_GTD_CNT_STALE_REJECTS, stale_rejects);
  check_exact(MG_GTD_CNT_PROTOCOL, protocol_errors);
  check_range(MG_GTD_CNT_DROPPED, view.dropped);
  uint32_t lost = read(MG_GTD_CNT_ERRLOG_LOST);
  mg::Counter lost_expect = model.errlog_lost(apb_access_at_);
  if (!lost_expect.contains(lost))
    throw Fail(format("CNT_ERRLOG_LOST = %u, model expects %s", lost, lost_expect.text().c_str()));
  if (!errors_injected) check_exact(MG_GTD_CNT_CORRECTED, 0);
  if (faults_injected) {
    if (!read(MG_GTD_CNT_UNCORRECTABLE)) throw Fail("CNT_UNCORRECTABLE = 0 after a FAULT");
  } else {
    check_exact(MG_GTD_CNT_UNCORRECTABLE, 0);
  }
  check_exact(MG_GTD_CNT_SCRUB_MISMATCH, 0);
}

void Env::final_checks() {
  quiesce();
  model.final_check(cycle_);
  check_counters();
  uint32_t buckets = read(MG_GTD_BUCKETS);
  if (buckets != model.buckets_open_mask())
    throw Fail(format("BUCKETS = 0x%x, model expects 0x%x", buckets, model.buckets_open_mask()));
  uint32_t date = read(MG_GTD_DATE);
  if (date != model.date()) throw Fail(format("DATE = %u, model expects %u", date, model.date()));
  uint32_t pool = read(MG_GTD_POOL);
  if (pool != model.expected_pool())
    throw Fail(format("POOL = %u, model expects %" PRIu64, pool, model.expected_pool()));
  uint32_t status = read(MG_GTD_STATUS);
  uint32_t expect_status = MG_GTD_STATUS_INIT_DONE | (model.enabled() ? MG_GTD_STATUS_ENABLED : 0);
  if (status != expect_status) throw Fail(format("STATUS = 0x%x at the end, expected 0x%x", status, expect_status));
  uint32_t high_water = read(MG_GTD_SKID_HIGH_WATER);
  if (high_water > 16) throw Fail(format("SKID_HIGH_WATER = %u beyond the 16-entry queue", high_water));
  read(MG_GTD_IRQ_STATUS);
}

// Results

void Env::metric(const std::string& name, double value, double limit) {
  std::printf("METRIC %s %g %g\n", name.c_str(), value, limit);
  if (value > limit) metrics_missed_ = true;
}

void Env::info(const std::string& text) { std::printf("INFO %s\n", text.c_str()); }

void Env::print_history() const {
  evt_history_.print();
  exp_history_.print();
  rsp_history_.print();
  apb_history_.print();
}

}  // namespace tb
