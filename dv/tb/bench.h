// Top-level testbench harness

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../ahb/ahb_bfm.h"
#include "../common/tx_regs.h"
#include "al_model.h"

class VerilatedContext;
class Val_uwb_tx;

namespace reg = txreg;

constexpr uint64_t kSampleMask = (uint64_t{1} << 36) - 1;
constexpr int kPipe = 6;
constexpr int kArmLatency = 1;
constexpr int kDecideLatency = 4;
constexpr int kAbortTail = 12;
constexpr int kAbortHold = 16;
constexpr int kRecordLatency = 4;
constexpr uint32_t kSlotPeriodMin = 65536;
constexpr int kSlotEnableLead = 64;
constexpr int kSlotReadyLatency = 40;
constexpr int kSlotStepLatency = 2;
constexpr int kCwLatency = 2;
constexpr int kPnStartDelay = 32;
constexpr int kPnStopBound = 24;
constexpr int kRepeatPushWait = 4;
constexpr int kPollArmLatency = 1;

using ahb::Beat;
using ahb::kBusy;
using ahb::kIdle;
using ahb::kNonSeq;
using ahb::kSeq;
using ahb::read_beat;
using ahb::write_beat;

struct Record {
  int status = 0;
  int buffer = 0;
  int seq = 0;
  uint64_t ts = 0;
  uint64_t read_cycle = 0;
};

enum class Expect { kSent, kLate, kEither, kAborted, kAny, kFlushed, kCut, kDropped, kNoPoll };

// One window outcome on the i_poll_* inputs
struct PollEvent {
  uint64_t cycle = 0;
  bool match = false;
  uint64_t time = 0;
  int cfo = 0;  // signed, 12 bits
};

struct Frame {
  al::Desc d;
  std::vector<uint8_t> txbuf;
  uint64_t push_cycle = 0;  // data phase of DESC_PUSH
  bool idle_armed = false;  // arm and decision cycles are known exactly
  uint64_t epoch_cycle = 0;
  uint64_t epoch_time = 0;
  Expect expect = Expect::kSent;
  int seq = -1;
  uint64_t order = 0;       // arm order, with repetitions right behind their descriptor
  bool repetition = false;  // repetition k >= 1 of a repeated descriptor, timed as an at-time frame
  int slot_run = -1;        // slot timer run in force at push
  int64_t arm_lo = -1;      // bounds on the arm cycle while a test mode holds the queue
  int64_t arm_hi = -1;
  // Response: the outcome that its trigger latch takes, found by the scoreboard from the driven events
  int64_t outcome_cycle = -1;
  bool triggered = false;
  al::Poll poll;
  // Filled by the scoreboard
  bool have_record = false;
  Record record;
};

struct Window {
  int64_t start;
  int64_t end;
  int64_t fuzzy_from;  // start may lie anywhere in [fuzzy_from, start]
};

// One enabled stretch of the slot timer
struct SlotRun {
  al::SlotConfig config;
  uint64_t enable_cycle = 0;  // data phase of the enabling write
  uint64_t enable_time = 0;   // system time in that cycle
  mutable std::vector<uint64_t> reach;

  uint64_t reach_cycle(uint64_t k) const;  // first cycle whose time is at or past S_k
  uint64_t offered(uint64_t cycle) const;  // index of the first start offered in a cycle
};

class Bench : public ahb::Master<Bench, Val_uwb_tx> {
 public:
  Bench(VerilatedContext* context, uint64_t seed, const std::string& name);
  ~Bench();

  // Clock, reset and time
  void tick();
  void run_until(uint64_t cycle);
  void reset(int cycles);
  void reset_with_transfers(int cycles, std::vector<Beat>& beats);
  void reset_during(uint64_t start, int cycles, uint64_t first_address, std::vector<Beat>& beats);
  void set_time_tracked(bool tracked) { time_tracked_ = tracked; }
  void assume_seq_next(int value);
  uint64_t reset_end() const { return epoch_cycle_; }
  uint64_t cycle() const { return cycle_; }
  bool irq_out() const;
  uint64_t time_at(uint64_t cycle) const;
  uint64_t now_time() const { return time_at(cycle_); }
  int64_t sample_g(uint64_t sample_index, uint64_t epoch_cycle, uint64_t epoch_time) const;
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }

  // Bus
  void set_other_slave_waits(double probability) { set_other_waits(probability); }

  // Registers and descriptors
  void stage(const al::Desc& d);
  int push(const al::Desc& d, bool expect_error = false);
  int push_staged(const al::Desc& d, bool expect_error = false);
  int push_staged_with(const al::Desc& d, std::vector<Beat>& beats);
  void note_abort(uint64_t cycle);
  bool push_raw(uint64_t* data_cycle);
  void load_time(uint64_t value, bool expect_taken);
  void write_buffer(int buffer, const std::vector<uint8_t>& bytes);
  void abort(bool flush = false);
  void flush();
  void drain_records();
  uint32_t status();
  void set_push_waits(int waits) { set_write_waits(reg::kDescPush, waits); }
  void set_queue_held(bool held) { queue_held_ = held; }
  int add_repetition(int base, uint64_t t_r, Expect expect);

  // Slot timer
  bool slot_enable(al::SlotConfig& config, int64_t ahead, bool expect_taken);
  bool slot_enable_at(al::SlotConfig& config, bool expect_taken);
  bool slot_disable(bool expect_taken);
  bool slot_on() const { return slot_on_; }
  const SlotRun& slot_run() const { return slot_runs_.at(static_cast<size_t>(slot_current_)); }
  uint32_t slot_ctrl_value(const al::SlotConfig& config) const;
  void check_slot_next(const char* what);

  // Window outcomes, driven on i_poll_* in the cycle given; with noise the other inputs carry
  // random values while i_poll_valid is low
  void poll_at(uint64_t cycle, bool match, uint64_t time, int cfo);
  void set_poll_noise(bool noise) { poll_noise_ = noise; }
  const std::vector<PollEvent>& poll_history() const { return poll_history_; }
  bool latched_outcome(const Frame& f, PollEvent* event) const;

  // Samples and enable windows that belong to no frame, such as CW and PN output
  void expect_samples(const std::vector<std::pair<int64_t, int8_t>>& samples);
  void expect_window(int e, int64_t start, int64_t end);

  // Scoreboard
  void wait_quiet(uint64_t limit);
  void check_batch();
  Frame& frame(int id) { return frames_[static_cast<size_t>(id)]; }
  int frames_in_batch() const { return static_cast<int>(frames_.size()); }
  uint64_t abort_cycle() const { return abort_cycle_; }
  bool bench_idle() const;
  al::AfeState afe_state(uint64_t cycle) const;
  bool enable_at(int e, uint64_t cycle) const;
  uint64_t frame_c0(const Frame& f, uint64_t t_first) const;
  uint64_t predicted_c_dec() const { return cycle_ + 1 + kArmLatency + kDecideLatency; }
  void dump_frame(int id, const std::string& path);

  // Results
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool failed() const { return failures_ > 0; }
  int failures() const { return failures_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t total_cycles() const { return cycle_; }
  void set_quiet_fail(bool quiet) { quiet_ = quiet; }
  std::array<uint8_t, 2048>& mirror() { return mirror_; }
  int seq_next() const { return seq_next_; }
  void set_seq_next(int value);
  const std::vector<Record>& records() const { return records_; }

  // Raw observations: nonzero lane samples by absolute slot (cycle x 5 + lane), RMARKER slots,
  // and enable edges (cycle, new level) of tx, pa and lo
  const std::vector<std::pair<int64_t, int8_t>>& seen() const { return seen_; }
  const std::vector<int64_t>& rmarkers() const { return rmarkers_; }
  const std::vector<std::pair<uint64_t, bool>>& enable_edges(int e) const {
    return enables_[static_cast<size_t>(e)];
  }

 private:
  friend class ahb::Master<Bench, Val_uwb_tx>;

  void monitor();
  void drive_poll();
  void reset_bookkeeping();
  std::vector<size_t> arm_order() const;

  std::unique_ptr<Val_uwb_tx> top_;
  std::string name_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  bool in_reset_ = false;
  uint64_t reset_start_ = 0;
  uint64_t epoch_cycle_ = 0;
  uint64_t epoch_time_ = 0;
  uint64_t reset_release_ = 0;
  uint64_t time_previous_ = 0;
  bool time_tracked_ = true;
  int failures_ = 0;
  bool quiet_ = false;

  // Observations
  std::vector<std::pair<int64_t, int8_t>> seen_;
  std::vector<int64_t> rmarkers_;
  std::array<std::vector<std::pair<uint64_t, bool>>, 3> enables_;
  std::array<bool, 3> enable_now_{};
  std::array<bool, 3> enable_base_{};
  uint64_t batch_start_ = 0;

  // Frames and records
  std::vector<Frame> frames_;
  std::vector<Record> records_;
  std::array<uint8_t, 2048> mirror_{};
  int seq_next_ = 0;
  int seq_after_reset_ = 0;
  bool seq_reset_pending_ = false;
  uint64_t abort_cycle_ = 0;
  bool abort_seen_ = false;
  bool abort_in_batch_ = false;
  uint64_t cut_cycle_ = 0;
  bool cut_ = false;
  int dump_id_ = -1;
  std::string dump_path_;
  bool queue_held_ = false;
  std::vector<std::pair<int64_t, int8_t>> extra_samples_;
  std::array<std::vector<Window>, 3> extra_windows_;

  // Window outcomes to drive and those driven in this batch
  std::vector<PollEvent> polls_;
  std::vector<PollEvent> poll_history_;
  bool poll_noise_ = false;
  uint64_t poll_reset_cycle_ = 0;

  // Slot timer runs, kept across batches
  std::vector<SlotRun> slot_runs_;
  int slot_current_ = -1;
  bool slot_on_ = false;
};

extern template class ahb::Master<Bench, Val_uwb_tx>;
