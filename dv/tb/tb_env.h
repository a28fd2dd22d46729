// Top-level test environment around Vmg_sweeper
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "mg_gtd_regs.h"
#include "mg_model.h"
#include "tb_book.h"

class Vmg_sweeper;
class VerilatedContext;
class VerilatedFstC;

namespace tb {

// printf into a string, for check messages
std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

struct Fail : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 0;
  int node_aw = 16;
  bool trace = false;
  bool twin = false;
  int argc = 0;
  char** argv = nullptr;
};

enum class Grant { kAlways, kHalf, kRandom, kOff };

// SECDED-protected RAMs the tests can corrupt
enum class Ram { kNext, kPrev, kInfo, kSlots };

class History {
 public:
  explicit History(const char* name) : name_(name) {}
  void add(uint64_t cycle, const std::string& text);
  void print() const;
  void clear() { lines_.clear(); }

 private:
  const char* name_;
  std::deque<std::string> lines_;
};

// One error-log entry as read from the head of the log
struct LogEntry {
  uint64_t index;
  unsigned code;
  uint32_t info, order;
};

struct Outstanding {
  bool busy = false;
  uint32_t filing = 0;
  unsigned handle = 0, gen = 0;
  uint64_t cycle = 0;
};

class Env {
 public:
  explicit Env(const Options& options);
  ~Env();

  // clock and time
  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t cycle() const { return cycle_; }
  uint64_t set_time_rate(uint64_t ns_per_cycle);
  uint64_t jump_time(uint64_t ns);
  void settle_time() { run(kLookahead + 8); }
  uint64_t now_tick() const { return model.timeline().max_tick_by(cycle_); }
  uint64_t time_rate() const { return time_rate_; }
  uint64_t committed_cycle() const { return model.timeline().size() - 1; }

  // registers
  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t value);
  bool last_slverr() const { return last_slverr_; }
  // First access cycle of the last transfer, in which a write takes effect and a read samples
  uint64_t apb_access_cycle() const { return apb_access_at_; }
  uint64_t read_cur_tick();

  // APB pins cycle by cycle. drive_apb applies the inputs and settles the
  // design ahead of the next step(), so the outputs it returns are the ones
  // that step samples. Such a transfer bypasses the model, and the caller
  // releases the bus with release_apb when it is done.
  struct ApbOutputs {
    uint32_t prdata;
    bool pready, pslverr, irq;
  };
  ApbOutputs drive_apb(bool select, bool enable, bool write, uint32_t addr, uint32_t data);
  void release_apb();

  // events
  void send(const mg::Event& event);
  void send_beat(uint64_t data, bool last);
  void wait_events_sent(uint64_t limit = 200000);
  size_t events_queued() const { return beats_.size() + (evt_valid_ ? 1 : 0); }
  void set_event_gap(unsigned min_cycles, unsigned max_cycles);
  void traffic(bool on) { traffic_on_ = on; }

  // streams
  void set_grant(Grant mode, double probability = 0.5);
  void inject_reply(uint32_t data, uint64_t delay = 0);
  unsigned outstanding() const;
  bool request_waiting() const { return exp_hold_; }
  uint64_t waiting_data() const { return exp_hold_data_; }

  // replicas
  void set_twin_skew(int64_t ns, int64_t cycles);
  const std::vector<uint64_t>& dut_requests() const { return dut_requests_; }
  const std::vector<uint64_t>& twin_requests() const { return twin_requests_; }

  // memory error injection
  uint64_t peek(Ram ram, unsigned addr) const;
  void poke(Ram ram, unsigned addr, uint64_t value);
  static unsigned ram_width(Ram ram);
  static unsigned ram_depth(Ram ram);

  // lifecycle
  void reset_dut(unsigned cycles = 8);
  void init();
  void wait_ready();
  void enable(bool on = true);
  void write_date(unsigned date);
  // Pops every entry through the model and returns them in log order
  std::vector<LogEntry> drain_errlog();
  void quiesce(uint64_t limit = 2000000);
  void check_counters();
  void final_checks();
  void clear_counters();

  // results
  void metric(const std::string& name, double value, double limit);
  void info(const std::string& text);
  bool metrics_missed() const { return metrics_missed_; }
  void print_history() const;

  static constexpr uint64_t kLookahead = 256;
  static constexpr uint64_t kInitLimit = 140000;
  static constexpr unsigned kApbWaitLimit = 16;
  // CUR_TICK_HI and NOW_TICK_HI hold tick bits 44:32
  static constexpr uint64_t kTickHighMask = 0x1FFF;

  Options options;
  std::mt19937_64 rng;
  mg::Model model;
  Book book;
  TrafficMix mix;
  std::function<void(uint64_t, const mg::Request&, uint32_t)> on_request;
  std::function<void(uint64_t, uint32_t)> on_reply;
  std::function<void(uint64_t, const mg::EventRecord&)> on_event;
  // s_evt TVALID, TREADY and TLAST in every cycle out of reset
  std::function<void(uint64_t, bool, bool, bool)> on_evt_cycle;

  uint64_t requests_sent = 0;
  uint64_t accepts = 0;
  uint64_t stale_rejects = 0;
  uint64_t protocol_errors = 0;
  uint64_t evt_ready_low_after_init = 0;
  bool errors_injected = false;
  bool faults_injected = false;

 private:
  // RAM words and checker state for tb_root.cpp
  friend class Backdoor;

  struct Beat {
    uint64_t data;
    bool last;
    bool first;
  };

  void apply_inputs();
  void sample();
  void drive();
  void commit_time();
  void compare_twin();
  void check_irq(uint32_t irq_status);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmg_sweeper> dut_;
  std::unique_ptr<Vmg_sweeper> twin_;
  bool skewed_ = false;
  int64_t twin_skew_ns_ = 0, twin_skew_cycles_ = 0;
  std::vector<uint64_t> dut_requests_, twin_requests_;
  std::unique_ptr<VerilatedFstC> trace_;
  uint64_t cycle_ = 0;
  uint64_t reset_cycle_ = 0;

  // input state
  bool rst_n_ = false;
  uint64_t time_next_ns_ = 0;
  uint64_t time_rate_ = 0;
  bool evt_valid_ = false;
  Beat evt_beat_{0, false, false};
  std::deque<Beat> beats_;
  uint64_t events_enqueued_ = 0, events_taken_ = 0;
  unsigned gap_min_ = 2, gap_max_ = 2;
  uint64_t next_event_at_ = 0;
  bool traffic_on_ = false;
  Grant grant_ = Grant::kAlways;
  double grant_probability_ = 0.5;
  bool exp_ready_ = true;
  bool rsp_valid_ = false;
  uint32_t rsp_data_ = 0;
  bool psel_ = false, penable_ = false, pwrite_ = false;
  uint32_t paddr_ = 0, pwdata_ = 0;
  void transfer(bool write, uint32_t addr, uint32_t value);

  // monitors
  bool init_seen_ = false;
  bool exp_hold_ = false;
  uint64_t exp_hold_data_ = 0;
  uint64_t exp_rise_ = 0;
  uint32_t apb_rdata_ = 0;
  bool last_slverr_ = false;
  bool apb_done_ = false;
  uint64_t apb_access_at_ = 0;
  Outstanding window_[32];
  bool abandoned_[32] = {};
  uint32_t irq_enable_ = 0;
  bool metrics_missed_ = false;
  uint64_t requests_sent_epoch_ = 0;
  bool requests_cleared_ = false;

  History evt_history_{"s_evt"};
  History exp_history_{"m_exp"};
  History rsp_history_{"s_rsp"};
  History apb_history_{"apb"};
};

}  // namespace tb
