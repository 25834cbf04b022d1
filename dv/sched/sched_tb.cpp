// Timebase, scheduler and AFE sequencer testbench

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Val_sched_tb.h"
#include "verilated.h"

#include "../cov/coverage_dump.h"

namespace {

constexpr uint64_t kMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kHalf = uint64_t{1} << 39;
constexpr int64_t kLeadFixed = 128;
constexpr int64_t kDecide = 4;
constexpr int64_t kPipe = 6;
constexpr int64_t kAbortTail = 12;
constexpr int64_t kUnits = 80;
constexpr uint64_t kSymbolUnits = 32512;
constexpr int64_t kOpen = INT64_MAX;
constexpr int kEnables = 3;
constexpr int64_t kWatchdog = 400000;

// Descriptor fields that reach the scheduler, with the slot starts offered at its arm
struct Desc {
  bool immediate = false;
  bool slot = false;
  bool response = false;
  bool cancel = false;
  uint64_t poll_time = 0;
  uint64_t sched_time = 0;
  uint32_t slot_offset = 0;
  std::array<uint64_t, 2> slot_start{};
  std::array<uint16_t, 2> jitter{};
  uint16_t antd = 0;
  int preamble = 16;
  std::array<int, kEnables> lead{};
  std::array<int, kEnables> lag{};
};

// One armed frame as the specification places it
struct Frame {
  Desc desc;
  int64_t c_arm = 0;
  int64_t c_dec = 0;
  bool decided = false;
  bool late = false;
  int taken = 0;
  bool cancelled = false;
  uint64_t t_r = 0;
  int phase = 0;
  int64_t c0 = -1;
  int lane = 0;
  std::array<int64_t, kEnables> rise{};
  int64_t length = 50;
  int64_t c31 = -1;
  bool tail_done = false;
  bool go_seen = false;
};

struct Window {
  int frame;
  int64_t start;
  int64_t end;
  int lag;
};

uint64_t span_units(int preamble) { return uint64_t(preamble + 8) * kSymbolUnits; }

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), dut_(new Val_sched_tb(context)), assert_errors_(context->errorCount()) {}

  ~Bench() { dut_->final(); }

  // Scenario bookkeeping
  int errors = 0;
  int64_t cycle = 0;
  std::vector<Frame> frames;
  uint64_t time = 0;

  void error(const char* what, uint64_t got, uint64_t want) {
    if (errors < 20) {
      std::printf("  cycle %" PRId64 ": %s got %" PRIu64 " want %" PRIu64 "\n", cycle, what, got,
                  want);
    }
    errors++;
  }

  // Reset the design and the model together
  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) {
      step_inputs_reset();
    }
    clear_model();
  }

  void clear_model() {
    for (auto& f : frames) {
      if (!f.tail_done) f.cancelled = true;
    }
    for (auto& list : windows_) list.clear();
    high_.fill(0);
    forced_last_ = false;
    mask_until_ = -1;
    time = 0;
    for (auto& f : frames) f.tail_done = true;
  }

  // The model's view of an enable in the current cycle
  bool enable(int e) const {
    if (forced_last_) return true;
    for (const auto& w : windows_[e]) {
      if (w.start <= cycle && cycle <= w.end) return true;
    }
    return false;
  }

  bool busy_model() const {
    for (const auto& f : frames) {
      if (f.cancelled) continue;
      int64_t end = f.decided ? (f.late ? f.c_dec : f.c0) : f.c_dec;
      if (f.c_arm < cycle && cycle <= end) return true;
    }
    return false;
  }

  bool idle() const {
    if (pending_arm_ || pending_abort_ || pending_load_) return false;
    for (const auto& f : frames) {
      if (f.cancelled) continue;
      if (!f.decided || (!f.late && f.c0 >= cycle)) return false;
    }
    return true;
  }

  // Cycle of the next decision for a frame armed now
  uint64_t decision_time() const { return (time + kDecide * kUnits) & kMask; }

  // Queue actions for the coming cycle
  void arm(const Desc& d, int64_t length) {
    pending_arm_ = true;
    pending_desc_ = d;
    pending_length_ = length;
  }
  void abort() { pending_abort_ = true; }
  void force(bool on) { force_ = on; }
  void load(uint64_t value) {
    pending_load_ = true;
    pending_load_value_ = value & kMask;
  }

  // Run one cycle with checks
  void step() {
    auto* d = dut_.get();
    std::array<bool, kEnables> en{};
    for (int e = 0; e < kEnables; e++) {
      en[e] = enable(e);
      high_[e] = en[e] ? std::min(high_[e] + 1, 4095) : 0;
    }
    const bool abort_now = pending_abort_;

    // Inputs of this cycle
    d->i_rst_n = 1;
    d->i_load = pending_load_;
    d->i_load_value = pending_load_value_;
    d->i_abort = abort_now;
    d->i_force = force_;
    d->i_arm = pending_arm_;
    const Desc& a = pending_desc_;
    d->i_timing = a.response ? 3 : (a.immediate ? 0 : (a.slot ? 2 : 1));
    d->i_sched_time = a.sched_time;
    d->i_poll_time = (pending_arm_ && a.response) ? a.poll_time : noise() & kMask;
    d->i_cancel = (pending_arm_ && a.response) ? a.cancel : (noise() & 1);

    // Slot starts of a slot arm, noise in every other cycle
    if (pending_arm_ && a.slot) {
      d->i_slot_offset = a.slot_offset;
      d->i_slot_start_a = a.slot_start[0];
      d->i_slot_start_b = a.slot_start[1];
      d->i_slot_jitter_a = a.jitter[0];
      d->i_slot_jitter_b = a.jitter[1];
    } else {
      d->i_slot_offset = uint32_t(noise());
      d->i_slot_start_a = noise() & kMask;
      d->i_slot_start_b = noise() & kMask;
      d->i_slot_jitter_a = uint16_t(noise());
      d->i_slot_jitter_b = uint16_t(noise());
    }
    d->i_antd = a.antd;
    d->i_preamble_len = a.preamble;
    d->i_lead_tx = a.lead[0];
    d->i_lead_pa = a.lead[1];
    d->i_lead_lo = a.lead[2];
    d->i_lag_tx = a.lag[0];
    d->i_lag_pa = a.lag[1];
    d->i_lag_lo = a.lag[2];

    // Play the shaper: last tap of a frame in its c31
    bool last_tap = false;
    int last_frame = -1;
    for (size_t i = 0; i < frames.size(); i++) {
      const Frame& f = frames[i];
      if (f.c31 == cycle && !f.tail_done) {
        last_tap = true;
        last_frame = int(i);
      }
    }
    d->i_last_tap = last_tap;

    // Expected events of this cycle
    bool want_busy = pending_arm_ || busy_model();
    bool want_decide = false;
    bool want_late = false;
    uint64_t want_t_r = 0;
    int want_phase = 0;
    bool want_go = false;
    int want_lane = 0;
    std::array<bool, kEnables> want_rise{};

    if (pending_arm_ && !abort_now) {
      Frame f;
      f.desc = pending_desc_;
      f.c_arm = cycle;
      f.c_dec = cycle + kDecide;
      f.length = pending_length_;
      frames.push_back(f);
    }

    for (size_t i = 0; i < frames.size(); i++) {
      Frame& f = frames[i];
      if (f.cancelled) continue;
      if (!f.decided && f.c_dec == cycle && !abort_now) {
        decide(f, int(i), en);
        want_decide = true;
        want_late = f.late;
        want_t_r = f.t_r;
        want_phase = f.phase;
      }
      if (f.decided && !f.late && !abort_now) {
        if (f.c0 - kPipe == cycle) {
          want_go = true;
          want_lane = f.lane;
          f.go_seen = true;
        }
        for (int e = 0; e < kEnables; e++) {
          if (f.rise[e] == cycle) want_rise[e] = true;
        }
      }
    }

    d->i_clk = 0;
    tick();

    // Compare outputs
    if (d->o_time != time) error("o_time", d->o_time, time);
    if (d->o_busy != want_busy) error("o_busy", d->o_busy, want_busy);
    if (d->o_decide != want_decide) error("o_decide", d->o_decide, want_decide);
    if (want_decide) {
      if (d->o_late != want_late) error("o_late", d->o_late, want_late);
      if (d->o_t_r != want_t_r) error("o_t_r", d->o_t_r, want_t_r);
      if (d->o_phase != want_phase) error("o_phase", d->o_phase, want_phase);
    }
    if (d->o_go != want_go) error("o_go", d->o_go, want_go);
    if (want_go && d->o_go_lane != want_lane) error("o_go_lane", d->o_go_lane, want_lane);
    for (int e = 0; e < kEnables; e++) {
      const bool rise = (d->o_afe_rise >> e) & 1;
      if (rise != want_rise[e]) error("o_afe_rise", rise, want_rise[e]);
      const bool out = (d->o_en >> e) & 1;
      if (out != en[e]) {
        char what[32];
        std::snprintf(what, sizeof what, "enable %d", e);
        error(what, out, en[e]);
      }
    }
    const int got_high[kEnables] = {d->o_high_tx, d->o_high_pa, d->o_high_lo};
    for (int e = 0; e < kEnables; e++) {
      if (got_high[e] != high_[e]) error("o_high_cycles", got_high[e], high_[e]);
    }

    // Coverage of the events seen
    if (want_go) {
      lanes_seen_[want_lane] = true;
    }

    // Last tap closes the frame's windows unless masked by an abort
    if (last_tap) {
      Frame& f = frames[last_frame];
      f.tail_done = true;
      if (abort_now || cycle <= mask_until_) {
        masked_taps_++;
      } else {
        for (int e = 0; e < kEnables; e++) {
          for (auto& w : windows_[e]) {
            if (w.frame == last_frame && w.end == kOpen) w.end = cycle + w.lag;
          }
        }
      }
    }

    // Abort: cancel frames and end every open window
    if (abort_now) {
      for (size_t i = 0; i < frames.size(); i++) {
        Frame& f = frames[i];
        if (f.cancelled) continue;
        if (!f.decided || (!f.late && !f.tail_done)) {
          f.cancelled = true;
          // Bench drops the shaper's last tap once its chips are cut
          if (f.c31 > cycle + kAbortTail || f.c31 < 0) f.tail_done = true;
        }
      }
      for (int e = 0; e < kEnables; e++) {
        auto& list = windows_[e];
        list.erase(std::remove_if(list.begin(), list.end(),
                                  [&](const Window& w) { return w.start > cycle; }),
                   list.end());
        for (auto& w : list) {
          if (w.end == kOpen) w.end = cycle + kAbortTail + w.lag;
        }
      }
      mask_until_ = cycle + kAbortTail;
    }

    // Clock edge
    d->i_clk = 1;
    tick();
    cycle++;
    if (pending_load_) {
      time = pending_load_value_ & ~uint64_t{15};
    } else {
      time = (time + kUnits) & kMask;
    }
    pending_arm_ = false;
    pending_abort_ = false;
    pending_load_ = false;
    forced_last_ = force_;
    prune();
  }

  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles; i++) step();
  }

  // Run until the model is idle and every window has closed
  void drain() {
    int64_t limit = cycle + kWatchdog;
    while (!quiet()) {
      if (cycle >= limit) throw std::runtime_error("watchdog in drain");
      step();
    }
  }

  void wait_idle() {
    int64_t limit = cycle + kWatchdog;
    while (!idle()) {
      if (cycle >= limit) throw std::runtime_error("watchdog in wait for idle");
      step();
    }
  }

  bool quiet() const {
    if (!idle()) return false;
    for (const auto& f : frames) {
      if (!f.cancelled && !f.tail_done) return false;
    }
    for (int e = 0; e < kEnables; e++) {
      for (const auto& w : windows_[e]) {
        if (w.end >= cycle) return false;
      }
    }
    return true;
  }

  Frame& last() { return frames.back(); }
  int masked_taps() const { return masked_taps_; }
  bool lane_seen(int l) const { return lanes_seen_[l]; }
  int high(int e) const { return high_[e]; }
  bool enable_now(int e) const { return enable(e); }
  int slot_outcomes(int kind) const { return slot_outcomes_[kind]; }

 private:
  // Late rule, timestamp, start cycle and rises
  void decide(Frame& f, int index, const std::array<bool, kEnables>& en) {
    f.decided = true;
    const uint64_t t_dec = time;
    int need = 0;
    for (int e = 0; e < kEnables; e++) {
      int n = en[e] ? std::max(0, f.desc.lead[e] - high_[e]) : f.desc.lead[e];
      need = std::max(need, n);
    }
    const uint64_t min_d = uint64_t(kLeadFixed + need) * kUnits;
    const uint64_t span = span_units(f.desc.preamble);
    uint64_t t_first;
    if (f.desc.immediate) {
      t_first = (t_dec + min_d) & kMask;
      f.t_r = (t_first + span_units(f.desc.preamble)) & kMask;
      f.late = false;
    } else if (f.desc.slot) {
      // First candidate that is not late, else LATE with the second one's time
      f.late = true;
      for (int x = 0; x < 2; x++) {
        f.taken = x;
        const uint64_t sum = f.desc.slot_start[x] + f.desc.slot_offset + f.desc.jitter[x];
        f.t_r = (sum + f.desc.antd) & kMask;
        const uint64_t dist = (f.t_r - span - t_dec) & kMask;
        if (dist < kHalf && dist >= min_d) {
          f.late = false;
          break;
        }
      }
      t_first = (f.t_r - span) & kMask;
      slot_outcomes_[f.late ? 2 : f.taken]++;
    } else if (f.desc.response) {
      // RMARKER on the lane bus at T_p + D - T_antd, reported at T_p + D
      f.t_r = (f.desc.poll_time + f.desc.sched_time) & kMask;
      t_first = (f.t_r - f.desc.antd - span) & kMask;
      const uint64_t dist = (t_first - t_dec) & kMask;
      f.late = f.desc.cancel || dist >= kHalf || dist < min_d;
    } else {
      f.t_r = (f.desc.sched_time + f.desc.antd) & kMask;
      t_first = (f.t_r - span_units(f.desc.preamble)) & kMask;
      const uint64_t dist = (t_first - t_dec) & kMask;
      f.late = dist >= kHalf || dist < min_d;
    }
    f.phase = int(t_first & 15);
    if (f.late) {
      f.cancelled = false;
      f.tail_done = true;
      return;
    }
    const uint64_t dist = (t_first - t_dec) & kMask;
    f.c0 = f.c_dec + int64_t(dist / kUnits);
    f.lane = int((dist % kUnits) >> 4);
    f.c31 = f.c0 + f.length;
    for (int e = 0; e < kEnables; e++) {
      const int64_t start = std::max(f.c0 - f.desc.lead[e], f.c_dec + 1);
      f.rise[e] = start - 1;
      windows_[e].push_back(Window{index, start, kOpen, f.desc.lag[e]});
    }
  }

  void step_inputs_reset() {
    auto* d = dut_.get();
    d->i_rst_n = 0;
    d->i_arm = 0;
    d->i_abort = 0;
    d->i_force = force_;
    d->i_load = 0;
    d->i_last_tap = 0;
    d->i_clk = 0;
    tick();
    d->i_clk = 1;
    tick();
    cycle++;
    pending_arm_ = false;
    pending_abort_ = false;
    pending_load_ = false;
  }

  // Evaluate, and count every assertion that fired as a mismatch
  void tick() {
    context_->timeInc(1);
    dut_->eval();
    if (context_->errorCount() != assert_errors_) {
      std::printf("  cycle %" PRId64 ": design assertion failed\n", cycle);
      errors += context_->errorCount() - assert_errors_;
      assert_errors_ = context_->errorCount();
    }
  }

  // Free-running values for inputs that must be ignored
  uint64_t noise() {
    noise_ += 0x9E3779B97F4A7C15ull;
    uint64_t z = noise_;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }

  void prune() {
    for (int e = 0; e < kEnables; e++) {
      auto& list = windows_[e];
      list.erase(std::remove_if(list.begin(), list.end(),
                                [&](const Window& w) { return w.end != kOpen && w.end < cycle; }),
                 list.end());
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_sched_tb> dut_;
  int assert_errors_;
  std::array<std::vector<Window>, kEnables> windows_;
  std::array<int, kEnables> high_{};
  int64_t mask_until_ = -1;
  int masked_taps_ = 0;
  bool pending_arm_ = false;
  Desc pending_desc_;
  int64_t pending_length_ = 50;
  bool pending_abort_ = false;
  bool pending_load_ = false;
  uint64_t pending_load_value_ = 0;
  bool force_ = false;
  bool forced_last_ = false;
  uint64_t noise_ = 0;
  std::array<bool, 5> lanes_seen_{};
  std::array<int, 3> slot_outcomes_{};
};

// At-time descriptor whose first chip lies `cycles` after the decision, on a lane and phase
Desc at_time(const Bench& b, int64_t cycles, int lane, int phase, int preamble, uint16_t antd) {
  Desc d;
  d.immediate = false;
  d.preamble = preamble;
  d.antd = antd;
  const uint64_t t_first = (b.decision_time() + uint64_t(cycles) * kUnits + 16 * lane + phase) & kMask;
  d.sched_time = (t_first + span_units(preamble) - antd) & kMask;
  return d;
}

// At-time descriptor with an exact distance d from the decision time
Desc at_distance(const Bench& b, uint64_t dist, int preamble, uint16_t antd) {
  Desc d;
  d.immediate = false;
  d.preamble = preamble;
  d.antd = antd;
  const uint64_t t_first = (b.decision_time() + dist) & kMask;
  d.sched_time = (t_first + span_units(preamble) - antd) & kMask;
  return d;
}

// Response whose first chip lies dist after the decision time, for a poll at poll_time
Desc response_at(const Bench& b, uint64_t dist, uint64_t poll_time, int preamble, uint16_t antd) {
  Desc d;
  d.response = true;
  d.preamble = preamble;
  d.antd = antd;
  d.poll_time = poll_time & kMask;
  const uint64_t t_first = (b.decision_time() + dist) & kMask;
  d.sched_time = (t_first + span_units(preamble) + antd - d.poll_time) & kMask;
  return d;
}

// Slot descriptor from explicit starts, offset, jitters and antenna delay
Desc at_slot_raw(const std::array<uint64_t, 2>& start, uint32_t offset,
                 const std::array<uint16_t, 2>& jitter, int preamble, uint16_t antd) {
  Desc d;
  d.slot = true;
  d.preamble = preamble;
  d.antd = antd;
  d.slot_offset = offset;
  d.jitter = jitter;
  for (int x = 0; x < 2; x++) d.slot_start[x] = start[x] & kMask;
  return d;
}

// First-chip time of one slot candidate
uint64_t slot_first(const Desc& d, int x) {
  return (d.slot_start[x] + d.slot_offset + d.jitter[x] + d.antd - span_units(d.preamble)) & kMask;
}

// Slot descriptor whose candidates have their first chips dist_a and dist_b after the decision time
Desc at_slot(const Bench& b, uint64_t dist_a, uint64_t dist_b, int preamble, uint16_t antd,
             uint32_t offset, uint16_t jitter_a, uint16_t jitter_b) {
  const std::array<uint64_t, 2> dist = {dist_a, dist_b};
  const std::array<uint16_t, 2> jitter = {jitter_a, jitter_b};
  std::array<uint64_t, 2> start{};
  for (int x = 0; x < 2; x++) {
    start[x] = b.decision_time() + dist[x] + span_units(preamble) - offset - jitter[x] - antd;
  }
  return at_slot_raw(start, offset, jitter, preamble, antd);
}

// Load the time so that a frame armed next has the given decision time
void load_for_decision(Bench& b, uint64_t t_dec) {
  b.load((t_dec - kDecide * kUnits) & kMask);
  b.run(1);
  if (b.decision_time() != (t_dec & kMask)) {
    std::printf("  decision time %" PRIu64 " is not on the cycle grid\n", t_dec);
    b.errors++;
  }
}

void set_enables(Desc& d, int lead_tx, int lead_pa, int lead_lo, int lag_tx, int lag_pa,
                 int lag_lo) {
  d.lead = {lead_tx, lead_pa, lead_lo};
  d.lag = {lag_tx, lag_pa, lag_lo};
}

struct Outcome {
  int passed = 0;
  int failed = 0;
};

using Scenario = std::function<void(Bench&, std::mt19937_64&)>;

// Expect a decision outcome of the last armed frame
void expect_late(Bench& b, bool late, const char* what) {
  if (b.frames.empty()) {
    std::printf("  %s: no frame armed\n", what);
    b.errors++;
    return;
  }
  const Frame& f = b.last();
  if (!f.decided || f.late != late) {
    std::printf("  %s: model decision %s, expected %s\n", what, f.late ? "late" : "on time",
                late ? "late" : "on time");
    b.errors++;
  }
}

// Expect a slot decision: 0 first candidate, 1 second, 2 late
void expect_slot(Bench& b, int outcome, const char* what) {
  static const char* const kNames[] = {"first", "second", "late"};
  if (b.frames.empty() || !b.last().desc.slot) {
    std::printf("  %s: no slot frame armed\n", what);
    b.errors++;
    return;
  }
  const Frame& f = b.last();
  const int got = !f.decided ? -1 : (f.late ? 2 : f.taken);
  if (got != outcome) {
    std::printf("  %s: model took %s, expected %s\n", what, got < 0 ? "nothing" : kNames[got],
                kNames[outcome]);
    b.errors++;
  }
}

// Check the bench's own placement of the last frame
void expect_placement(Bench& b, int lane, int phase) {
  if (b.last().lane != lane || b.last().phase != phase) {
    std::printf("  bench placed lane %d phase %d, wanted %d %d\n", b.last().lane, b.last().phase,
                lane, phase);
    b.errors++;
  }
}

// Check that every lane has started a frame
void expect_every_lane(Bench& b) {
  for (int lane = 0; lane < 5; lane++) {
    if (!b.lane_seen(lane)) {
      std::printf("  lane %d never started\n", lane);
      b.errors++;
    }
  }
}

// Scenarios

void reset_first_cycle(Bench& b, std::mt19937_64&) {
  // Arm in the first cycle after reset
  Desc d = at_time(b, 400, 3, 11, 16, 100);
  set_enables(d, 20, 10, 200, 5, 0, 30);
  b.arm(d, 40);
  b.drain();
  expect_late(b, false, "arm after reset");

  // Time load in the first cycle after reset, then a frame across the wrap
  b.reset(2);
  b.load(kMask - 80 * 200 + 1);
  b.run(1);
  d = at_time(b, 400, 4, 15, 16, 0xFFFF);
  set_enables(d, 20, 10, 200, 5, 0, 30);
  b.arm(d, 40);
  b.drain();
  expect_late(b, false, "arm after load");
}

void lanes_and_phases(Bench& b, std::mt19937_64& rng) {
  for (int lane = 0; lane < 5; lane++) {
    for (int phase = 0; phase < 16; phase++) {
      Desc d = at_time(b, 140 + int(rng() % 60), lane, phase, 16 + int(rng() % 1009),
                       uint16_t(rng()));
      set_enables(d, int(rng() % 8), int(rng() % 8), int(rng() % 8), int(rng() % 8),
                  int(rng() % 8), int(rng() % 8));
      b.arm(d, 10 + int64_t(rng() % 20));
      b.wait_idle();
      expect_placement(b, lane, phase);
      b.drain();
    }
  }
  expect_every_lane(b);
}

void wrap_cases(Bench& b, std::mt19937_64& rng) {
  // Wrap between arm and decision, decision and go, go and first chip, and after
  const int64_t offsets[] = {2, 6, 100, 135, 137, 139, 2000};
  for (int64_t before : offsets) {
    b.load(kMask + 1 - uint64_t(before) * kUnits + 16 * (rng() % 5));
    b.run(1);
    Desc d = at_time(b, 140, 4, 15, 1024, 0xFFFF);
    set_enables(d, 3, 0, 9, 1, 2, 3);
    b.arm(d, 30);
    b.drain();
    expect_late(b, false, "wrap at-time");
    b.load(kMask + 1 - uint64_t(before) * kUnits);
    b.run(1);
    Desc i;
    i.immediate = true;
    i.preamble = 16 + int(rng() % 1009);
    set_enables(i, 7, 1, 0, 0, 4, 2);
    b.arm(i, 25);
    b.drain();
  }
}

void immediate_cases(Bench& b, std::mt19937_64& rng) {
  for (int k = 0; k < 12; k++) {
    Desc d;
    d.immediate = true;
    d.preamble = 16 + int(rng() % 1009);
    d.antd = uint16_t(rng());
    set_enables(d, int(rng() % 300), int(rng() % 300), int(rng() % 300), int(rng() % 300),
                int(rng() % 300), int(rng() % 300));
    b.arm(d, 20 + int64_t(rng() % 200));
    b.run(int64_t(rng() % 3));
    b.drain();
    expect_late(b, false, "immediate");
  }
}

void late_boundaries(Bench& b, std::mt19937_64&) {
  // Too soon by one unit and exactly at the limit, with a low lead of 300
  for (int low_side = 0; low_side < 2; low_side++) {
    const uint64_t limit = uint64_t(kLeadFixed + 300) * kUnits;
    Desc d = at_distance(b, low_side ? limit - 1 : limit, 64, 7);
    set_enables(d, 300, 20, 0, 10, 10, 10);
    b.arm(d, 30);
    b.drain();
    expect_late(b, low_side != 0, "lead limit");
  }
  // Limit with no lead at all
  for (int low_side = 0; low_side < 2; low_side++) {
    const uint64_t limit = uint64_t(kLeadFixed) * kUnits;
    Desc d = at_distance(b, low_side ? limit - 1 : limit, 16, 0);
    set_enables(d, 0, 0, 0, 0, 0, 0);
    b.arm(d, 30);
    b.drain();
    expect_late(b, low_side != 0, "fixed limit");
  }
  // In the past by one unit, and the edge of the half range
  const uint64_t past[] = {kMask, kMask - 80 * 5, kHalf};
  for (uint64_t dist : past) {
    Desc d = at_distance(b, dist, 100, 40);
    set_enables(d, 1, 1, 1, 1, 1, 1);
    b.arm(d, 30);
    b.drain();
    expect_late(b, true, "past");
  }
  // Far future just inside the half range, then abort in the countdown
  Desc far = at_distance(b, kHalf - 16, 100, 40);
  set_enables(far, 1, 1, 1, 1, 1, 1);
  b.arm(far, 30);
  b.run(50);
  expect_late(b, false, "far future");
  b.abort();
  b.drain();
}

void response_cases(Bench& b, std::mt19937_64& rng) {
  // On time at the limit and late one unit below, with a transmit path and enables low
  for (int low_side = 0; low_side < 2; low_side++) {
    const uint64_t limit = uint64_t(kLeadFixed + 300) * kUnits;
    Desc d = response_at(b, low_side ? limit - 1 : limit, rng(), 64, 123);
    set_enables(d, 300, 20, 0, 10, 10, 10);
    b.arm(d, 30);
    b.drain();
    expect_late(b, low_side != 0, "response lead limit");
  }

  // In the past, and a cancel that would have been on time
  Desc past = response_at(b, kMask - 15, rng(), 16, 4000);
  set_enables(past, 1, 1, 1, 1, 1, 1);
  b.arm(past, 30);
  b.drain();
  expect_late(b, true, "response in the past");
  Desc cancel = response_at(b, 400 * kUnits, rng(), 16, 7);
  cancel.cancel = true;
  set_enables(cancel, 10, 10, 10, 10, 10, 10);
  b.arm(cancel, 30);
  b.drain();
  expect_late(b, true, "cancelled response");

  // Every lane and phase, poll times across the wrap and random transmit paths
  for (int i = 0; i < 80; i++) {
    const uint64_t dist = uint64_t(kLeadFixed + 20 + rng() % 200) * kUnits + (rng() % 80);
    const uint64_t poll = (i % 2) ? (kMask - (rng() % 4000000)) : rng();
    Desc d = response_at(b, dist, poll, 16 + int(rng() % 64), uint16_t(rng()));
    set_enables(d, int(rng() % 20), int(rng() % 20), int(rng() % 20), 5, 5, 5);
    b.arm(d, 20 + int64_t(rng() % 100));
    b.drain();
    expect_late(b, false, "response placement");
  }

  // Abort between the arm and the decision
  Desc cut = response_at(b, 300 * kUnits, rng(), 16, 9);
  b.arm(cut, 30);
  b.run(2);
  b.abort();
  b.drain();
}

void lead_lag_extremes(Bench& b, std::mt19937_64&) {
  // Leads 0 and 4095 with lags 0 and 4095
  Desc d = at_time(b, 128 + 4095 + 20, 2, 5, 16, 0);
  set_enables(d, 0, 4095, 4095, 4095, 0, 4095);
  b.arm(d, 60);
  b.drain();
  expect_late(b, false, "extremes");
  d = at_time(b, 128 + 4095 - 1, 2, 5, 16, 0);
  set_enables(d, 0, 0, 4095, 0, 0, 0);
  b.arm(d, 60);
  b.drain();
  expect_late(b, true, "lead 4095 short by one cycle");
  d = at_time(b, 128 + 4095, 0, 0, 16, 0);
  set_enables(d, 0, 0, 4095, 0, 0, 0);
  b.arm(d, 60);
  b.drain();
  expect_late(b, false, "lead 4095 exactly");
}

void merged_windows(Bench& b, std::mt19937_64&) {
  // Frame A with long lags, frame B armed before A's last tap with long leads
  Desc a = at_time(b, 400, 1, 3, 16, 0);
  set_enables(a, 100, 50, 300, 2000, 4095, 1000);
  b.arm(a, 600);
  b.wait_idle();
  b.run(100);
  Desc c;
  c.immediate = true;
  c.preamble = 16;
  set_enables(c, 1500, 200, 4000, 10, 0, 50);
  b.arm(c, 100);
  b.drain();
  expect_late(b, false, "merged immediate");

  // Frame B at time, its lead window overlapping A's lag tail
  a = at_time(b, 300, 0, 0, 16, 0);
  set_enables(a, 10, 10, 10, 500, 500, 500);
  b.arm(a, 80);
  b.wait_idle();
  b.run(100);
  Desc d = at_time(b, 900, 4, 15, 16, 0);
  set_enables(d, 700, 600, 500, 0, 0, 0);
  b.arm(d, 40);
  b.drain();
  expect_late(b, false, "merged at-time");
}

void high_waives_lead(Bench& b, std::mt19937_64&) {
  // lo_en held high by the previous lag waives the part of its lead it covered
  Desc a = at_time(b, 200, 0, 0, 16, 0);
  set_enables(a, 5, 5, 5, 0, 0, 3000);
  b.arm(a, 20);
  b.wait_idle();
  b.run(30);
  const int covered = b.high(2) + 5;
  Desc d = at_time(b, 128 + 1000 - covered, 3, 7, 16, 0);
  set_enables(d, 0, 0, 1000, 0, 0, 0);
  b.arm(d, 20);
  b.run(6);
  expect_late(b, false, "waived lead");
  b.drain();
  // Same again one cycle short
  b.arm(a, 20);
  b.wait_idle();
  b.run(30);
  const int covered2 = b.high(2) + 5;
  d = at_time(b, 128 + 1000 - covered2 - 1, 3, 7, 16, 0);
  set_enables(d, 0, 0, 1000, 0, 0, 0);
  b.arm(d, 20);
  b.run(6);
  expect_late(b, true, "waived lead short by one");
  b.drain();
}

void abort_in_long_lead(Bench& b, std::mt19937_64&) {
  // Abort 100 cycles into a 4,000-cycle lo_en lead, then a frame 200 cycles away is late
  Desc a = at_time(b, 4400, 2, 9, 16, 0);
  set_enables(a, 10, 10, 4000, 10, 10, 500);
  b.arm(a, 50);
  b.run(4 + 400 + 100);
  if (!b.enable_now(2)) {
    std::printf("  lo_en not high before the abort\n");
    b.errors++;
  }
  b.abort();
  b.run(16);
  Desc d = at_time(b, 200, 0, 0, 16, 0);
  set_enables(d, 10, 10, 4000, 10, 10, 10);
  b.arm(d, 50);
  b.run(5);
  expect_late(b, true, "after abort in lead");
  b.drain();
}

void abort_points(Bench& b, std::mt19937_64& rng) {
  // Abort in the arm cycle, before the decision, at it, in the countdown and near the last tap
  const int64_t after[] = {0, 2, 4, 5, 60, 150, 250, 300, 303, 305, 315, 331, 332, 344, 350, 360};
  for (int64_t k : after) {
    Desc d = at_time(b, 300, int(rng() % 5), int(rng() % 16), 16, 0);
    set_enables(d, 30, 3, 120, 40, 0, 7);
    b.arm(d, 40);
    if (k == 0) {
      b.abort();
    } else {
      b.run(k);
      b.abort();
    }
    b.drain();
    if (k > kDecide) expect_late(b, false, "aborted frame");
  }
  if (b.masked_taps() == 0) {
    std::printf("  no last tap fell in an abort mask\n");
    b.errors++;
  }
}

void abort_two_windows(Bench& b, std::mt19937_64&) {
  // Abort while the frame on the air and the next one both hold open windows
  for (int newer_longer = 0; newer_longer < 2; newer_longer++) {
    Desc a = at_time(b, 300, 1, 2, 16, 0);
    set_enables(a, 20, 20, 20, newer_longer ? 10 : 900, 30, 400);
    b.arm(a, 500);
    b.wait_idle();
    b.run(100);
    Desc c;
    c.immediate = true;
    c.preamble = 16;
    set_enables(c, 2000, 2000, 2000, newer_longer ? 900 : 10, 400, 30);
    b.arm(c, 50);
    b.run(20);
    b.abort();
    b.drain();
  }
}

void reset_mid_countdown(Bench& b, std::mt19937_64& rng) {
  for (int k = 0; k < 4; k++) {
    Desc d = at_time(b, 3000, 1, 1, 16, 0);
    set_enables(d, 2000, 10, 100, 4000, 1, 1);
    b.arm(d, 40);
    b.run(200 + int64_t(rng() % 2700));
    b.reset(1 + int(rng() % 3));
    // First cycle after reset: arm at once
    Desc i;
    i.immediate = true;
    i.preamble = 20;
    set_enables(i, 1, 2, 3, 4, 5, 6);
    b.arm(i, 30);
    b.drain();
  }
}

void slot_lanes_and_phases(Bench& b, std::mt19937_64& rng) {
  // Every lane and phase on the first candidate, then on the second behind a late first
  for (int second = 0; second < 2; second++) {
    for (int lane = 0; lane < 5; lane++) {
      for (int phase = 0; phase < 16; phase++) {
        const uint64_t on_time = uint64_t(140 + rng() % 60) * kUnits + 16 * lane + phase;
        uint64_t dist_a = on_time;
        uint64_t dist_b = on_time + 65536 + rng() % (uint64_t{1} << 22);
        if (second) {
          dist_a = (rng() % 2) ? kMask - rng() % 100000 : rng() % uint64_t(kLeadFixed * kUnits);
          dist_b = on_time;
        }
        Desc d = at_slot(b, dist_a, dist_b, 16 + int(rng() % 1009), uint16_t(rng()),
                         uint32_t(rng()), uint16_t(rng()), uint16_t(rng()));
        set_enables(d, int(rng() % 8), int(rng() % 8), int(rng() % 8), int(rng() % 8),
                    int(rng() % 8), int(rng() % 8));
        b.arm(d, 10 + int64_t(rng() % 20));
        b.wait_idle();
        expect_slot(b, second, "lane and phase");
        expect_placement(b, lane, phase);
        b.drain();
      }
    }
  }
  expect_every_lane(b);
}

void slot_boundaries(Bench& b, std::mt19937_64& rng) {
  // Late-rule limits of both candidates with a low lo_en lead of 300
  const uint64_t limit = uint64_t(kLeadFixed + 300) * kUnits;
  struct Case {
    uint64_t dist_a;
    uint64_t dist_b;
    int outcome;
    bool far;
    const char* what;
  };
  const Case cases[] = {
      {limit, limit + 80 * 500, 0, false, "first at the limit"},
      {limit - 1, limit, 1, false, "first short by one unit, second at the limit"},
      {limit - 1, limit - 1, 2, false, "both short by one unit"},
      {limit + 80 * 40, limit - 1, 0, false, "first on time, second short"},
      {kMask, limit + 5, 1, false, "first one unit in the past"},
      {0, limit + 80 * 3 + 17, 1, false, "first at the decision time"},
      {kHalf, limit + 7, 1, false, "first at the half range"},
      {kMask, kMask - 80 * 3, 2, false, "both in the past"},
      {limit - 1, kHalf, 2, false, "second at the half range"},
      {kHalf - 16, limit, 0, true, "first just inside the half range"},
      {limit - 1, kHalf - 1, 1, true, "second just inside the half range"},
  };
  for (const Case& c : cases) {
    Desc d = at_slot(b, c.dist_a, c.dist_b, 16 + int(rng() % 1009), uint16_t(rng()),
                     uint32_t(rng()), uint16_t(rng()), uint16_t(rng()));
    set_enables(d, 20, 0, 300, 10, 10, 10);
    b.arm(d, 30);
    if (c.far) {
      b.run(50);
      expect_slot(b, c.outcome, c.what);
      b.abort();
    } else {
      b.drain();
      expect_slot(b, c.outcome, c.what);
    }
    b.drain();
  }

  // Limits with a lead partly covered by lo_en held high from the previous frame
  for (int k = 0; k < 3; k++) {
    Desc a = at_time(b, 200, 0, 0, 16, 0);
    set_enables(a, 5, 5, 5, 0, 0, 3000);
    b.arm(a, 20);
    b.wait_idle();
    b.run(30);
    const uint64_t waived = uint64_t(kLeadFixed + 1000 - (b.high(2) + 5)) * kUnits;
    const uint64_t dist_a = k == 0 ? waived : waived - 1;
    const uint64_t dist_b = k == 2 ? waived - 1 : waived;
    Desc d = at_slot(b, dist_a, dist_b, 16, 0, uint32_t(rng()), uint16_t(rng()), 0);
    set_enables(d, 0, 0, 1000, 0, 0, 0);
    b.arm(d, 20);
    b.run(6);
    expect_slot(b, k, "waived lead limit");
    b.drain();
  }
}

void slot_wrap(Bench& b, std::mt19937_64& rng) {
  // Starts on either side of the wrap, with T_r or T_first carried across it
  for (int k = 0; k < 12; k++) {
    const int preamble = 16 + int(rng() % 1009);
    const uint64_t span = span_units(preamble);
    const uint64_t start_a = (kMask + 1 - 2000 - rng() % 50000) & kMask;
    const uint64_t start_b = (start_a + 3200000 + rng() % 1000) & kMask;
    uint32_t offset = uint32_t(rng() % 100000);
    uint16_t antd = uint16_t(rng());
    std::array<uint16_t, 2> jitter = {uint16_t(rng()), uint16_t(rng())};
    if (k % 4 == 0) {
      offset = 0xFFFFFFFFu;
      antd = 0xFFFF;
      jitter = {0xFFFF, 0xFFFF};
    } else if (k % 4 == 1) {
      offset = uint32_t(span + 5000 + rng() % 1000);
    }
    Desc d = at_slot_raw({start_a, start_b}, offset, jitter, preamble, antd);
    set_enables(d, int(rng() % 50), int(rng() % 50), int(rng() % 50), 3, 2, 1);
    const int outcome = k % 3;
    const uint64_t limit = uint64_t(kLeadFixed + 50) * kUnits;
    const uint64_t target = slot_first(d, outcome == 0 ? 0 : 1);
    uint64_t dist = limit + 80 * (rng() % 20) + 16 * (rng() % 5) + (target & 15);
    if (outcome == 2) {
      dist = (rng() % 2) ? (limit - 80 * 50 - 1 - rng() % 4000) : kMask - rng() % 8000;
    }
    dist = (dist & ~uint64_t{15}) | (target & 15);
    load_for_decision(b, target - dist);
    b.arm(d, 30);
    b.drain();
    expect_slot(b, outcome, "across the wrap");
  }
}

void slot_jitter(Bench& b, std::mt19937_64& rng) {
  // Candidates set just short of the limit without jitter, so that the jitter decides
  const uint64_t limit = uint64_t(kLeadFixed + 40) * kUnits;
  for (int n = 0; n < 68; n++) {
    const int width = n % 17;
    const uint64_t mask = (uint64_t{1} << width) - 1;
    const std::array<uint16_t, 2> jitter = {uint16_t(rng() & mask), uint16_t(rng() & mask)};
    const int preamble = 16 + int(rng() % 1009);
    const uint32_t offset = uint32_t(rng());
    const uint16_t antd = uint16_t(rng());
    std::array<uint64_t, 2> start{};
    for (int x = 0; x < 2; x++) {
      const uint64_t bare = limit - 1 - rng() % (mask + 1);
      start[x] = b.decision_time() + bare + span_units(preamble) - offset - antd;
    }
    Desc d = at_slot_raw(start, offset, jitter, preamble, antd);
    set_enables(d, 40, int(rng() % 41), int(rng() % 41), 4, 5, 6);
    b.arm(d, 25);
    b.drain();
  }
  for (int kind = 0; kind < 3; kind++) {
    if (b.slot_outcomes(kind) == 0) {
      std::printf("  jitter never gave outcome %d\n", kind);
      b.errors++;
    }
  }
}

void force_windows(Bench& b, std::mt19937_64& rng) {
  // Lone windows, one past the count's saturation
  const int64_t lengths[] = {1, 2, 37, 4200};
  for (int64_t n : lengths) {
    b.force(true);
    b.run(n);
    if (!b.enable_now(0) || b.high(0) != int(std::min<int64_t>(n - 1, 4095))) {
      std::printf("  model not forced after %" PRId64 " cycles\n", n);
      b.errors++;
    }
    b.force(false);
    b.run(3 + int64_t(rng() % 5));
  }

  // Force in a frame's lead, over its first chip and into its lag tails
  Desc a = at_time(b, 600, 2, 6, 16, 0);
  set_enables(a, 200, 50, 400, 30, 300, 10);
  b.arm(a, 100);
  b.run(kDecide + 300);
  b.force(true);
  b.run(150);
  b.force(false);
  b.wait_idle();
  b.run(90);
  b.force(true);
  b.run(60);
  b.force(false);
  b.drain();

  // Forced cycles count toward h: the limit exactly and one unit short
  for (int shortfall = 0; shortfall < 2; shortfall++) {
    b.force(true);
    b.run(300);
    const uint64_t waived = uint64_t(kLeadFixed + 1000 - (b.high(2) + 5)) * kUnits;
    Desc d = at_distance(b, waived - shortfall, 16, 0);
    set_enables(d, 0, 0, 1000, 0, 0, 0);
    b.arm(d, 30);
    b.run(5);
    b.force(false);
    expect_late(b, shortfall != 0, "forced lead");
    b.drain();
  }

  // The same limit for a slot frame falling back to its second candidate
  b.run(3);
  b.force(true);
  b.run(700);
  const uint64_t waived = uint64_t(kLeadFixed + 1000 - (b.high(2) + 5)) * kUnits;
  Desc s = at_slot(b, waived - 1, waived, 40, 9, uint32_t(rng()), uint16_t(rng()), 0);
  set_enables(s, 0, 0, 1000, 0, 0, 0);
  b.arm(s, 30);
  b.run(5);
  expect_slot(b, 1, "forced lead, slot");
  b.run(20);
  b.force(false);
  b.drain();

  // Force in the abort cycle and through the abort tail
  a = at_time(b, 300, 1, 1, 16, 0);
  set_enables(a, 20, 20, 20, 100, 100, 100);
  b.arm(a, 40);
  b.run(kDecide + 300);
  b.force(true);
  b.abort();
  b.run(10);
  b.force(false);
  b.drain();

  // Force held through a reset
  b.force(true);
  b.run(10);
  b.reset(2);
  b.run(5);
  b.force(false);
  b.drain();
}

// Random frames, aborts and resets on one seed
void random_traffic(Bench& b, std::mt19937_64& rng) {
  int immediate = 0;
  for (int n = 0; n < 150; n++) {
    const int pick = int(rng() % 100);
    if (pick < 3) {
      b.load(rng());
      b.run(1);
    }
    Desc d;
    const int64_t length = 20 + int64_t(rng() % 400);
    const int lead_max = (rng() % 4 == 0) ? 4096 : 200;
    const int lag_max = (rng() % 4 == 0) ? 4096 : 200;
    int lead[3];
    int lag[3];
    for (int e = 0; e < 3; e++) {
      lead[e] = int(rng() % lead_max);
      lag[e] = int(rng() % lag_max);
    }
    if (rng() % 3 == 0) {
      d.immediate = true;
      d.preamble = 16 + int(rng() % 1009);
      d.antd = uint16_t(rng());
    } else {
      const int64_t ahead = int64_t(rng() % 600) - 50;
      const int64_t want = kLeadFixed + (rng() % 2 ? 0 : std::max({lead[0], lead[1], lead[2]}));
      uint64_t dist = (uint64_t(want + ahead) * kUnits + (rng() % 80)) & kMask;
      if (rng() % 20 == 0) dist = kHalf + (rng() % kHalf);
      d = at_distance(b, dist, 16 + int(rng() % 1009), uint16_t(rng()));
    }
    set_enables(d, lead[0], lead[1], lead[2], lag[0], lag[1], lag[2]);
    b.arm(d, length);
    if (d.immediate) immediate++;
    const int event = int(rng() % 100);
    if (event < 8) {
      b.run(int64_t(rng() % 300));
      b.abort();
      b.run(16 + int64_t(rng() % 20));
    } else if (event < 11) {
      b.run(int64_t(rng() % 300));
      b.reset(1 + int(rng() % 2));
    } else {
      b.wait_idle();
      // Arm the next frame near this one's last tap, as frame control would
      const Frame& f = b.last();
      if (!f.cancelled && !f.late) {
        const int64_t next = f.c31 - 32 + int64_t(rng() % 64);
        if (next > b.cycle) b.run(next - b.cycle);
      }
    }
  }
  b.drain();

  // Report the mix of outcomes
  int late = 0;
  int started = 0;
  int cancelled = 0;
  for (const auto& f : b.frames) {
    if (f.decided && f.late) late++;
    if (f.decided && !f.late && f.go_seen) started++;
    if (f.cancelled) cancelled++;
  }
  std::printf("  %zu frames: %d immediate, %d late, %d started, %d aborted or reset\n",
              b.frames.size(), immediate, late, started, cancelled);
}

}  // namespace

// Random timing modes, slot frames near both limits, force bursts, aborts and resets
void random_slot_traffic(Bench& b, std::mt19937_64& rng) {
  int bursts = 0;
  for (int n = 0; n < 150; n++) {
    if (rng() % 100 < 3) {
      b.load(rng());
      b.run(1);
    }
    const int64_t length = 20 + int64_t(rng() % 400);
    int lead[3];
    int lag[3];
    for (int e = 0; e < 3; e++) {
      lead[e] = int(rng() % ((rng() % 4 == 0) ? 4096 : 200));
      lag[e] = int(rng() % ((rng() % 4 == 0) ? 4096 : 200));
    }
    const int64_t want = kLeadFixed + (rng() % 2 ? 0 : std::max({lead[0], lead[1], lead[2]}));
    auto near_limit = [&]() {
      if (rng() % 10 == 0) return kHalf + rng() % kHalf;
      return (uint64_t(want + int64_t(rng() % 600) - 50) * kUnits + rng() % 80) & kMask;
    };
    Desc d;
    const int kind = int(rng() % 4);
    if (kind == 0) {
      d.immediate = true;
      d.preamble = 16 + int(rng() % 1009);
    } else if (kind == 1) {
      d = at_distance(b, near_limit(), 16 + int(rng() % 1009), uint16_t(rng()));
    } else {
      const uint64_t dist_a = near_limit();
      const uint64_t dist_b = (rng() % 2) ? dist_a + 65536 + rng() % 4000000 : near_limit();
      const uint64_t mask = (uint64_t{1} << (rng() % 17)) - 1;
      d = at_slot(b, dist_a, dist_b & kMask, 16 + int(rng() % 1009), uint16_t(rng()),
                  uint32_t(rng()), uint16_t(rng() & mask), uint16_t(rng() & mask));
    }
    set_enables(d, lead[0], lead[1], lead[2], lag[0], lag[1], lag[2]);
    b.arm(d, length);

    if (rng() % 5 == 0) {
      b.run(int64_t(rng() % 300));
      b.force(true);
      b.run(1 + int64_t(rng() % 200));
      b.force(false);
      bursts++;
    }

    const int event = int(rng() % 100);
    if (event < 8) {
      b.run(int64_t(rng() % 300));
      b.abort();
      b.run(16 + int64_t(rng() % 20));
    } else if (event < 11) {
      b.run(int64_t(rng() % 300));
      b.reset(1 + int(rng() % 2));
    } else {
      b.wait_idle();
      const Frame& f = b.last();
      if (!f.cancelled && !f.late) {
        const int64_t next = f.c31 - 32 + int64_t(rng() % 64);
        if (next > b.cycle) b.run(next - b.cycle);
      }
    }
  }
  b.drain();
  std::printf("  %zu frames, slot outcomes %d first, %d second, %d late, %d force bursts\n",
              b.frames.size(), b.slot_outcomes(0), b.slot_outcomes(1), b.slot_outcomes(2),
              bursts);
}

int main(int argc, char** argv) {

  struct Entry {
    const char* name;
    Scenario run;
    uint64_t seed;
  };
  std::vector<Entry> entries = {
      {"reset and first-cycle arm", reset_first_cycle, 1},
      {"every lane and phase", lanes_and_phases, 2},
      {"40-bit wrap", wrap_cases, 3},
      {"immediate frames", immediate_cases, 4},
      {"late boundaries", late_boundaries, 5},
      {"lead and lag extremes", lead_lag_extremes, 6},
      {"merged windows", merged_windows, 7},
      {"high enable waives lead", high_waives_lead, 8},
      {"abort in a long lead", abort_in_long_lead, 9},
      {"abort points", abort_points, 10},
      {"reset in mid-countdown", reset_mid_countdown, 11},
      {"abort with two open windows", abort_two_windows, 12},
      {"slot frames on every lane and phase", slot_lanes_and_phases, 13},
      {"slot late-rule limits", slot_boundaries, 14},
      {"slot candidates across the wrap", slot_wrap, 15},
      {"slot jitter", slot_jitter, 16},
      {"forced enables", force_windows, 17},
      {"response frames", response_cases, 18},
  };
  for (uint64_t seed = 101; seed <= 106; seed++) {
    entries.push_back({"random traffic", random_traffic, seed});
  }
  for (uint64_t seed = 201; seed <= 204; seed++) {
    entries.push_back({"random slot and force traffic", random_slot_traffic, seed});
  }

  Outcome total;
  for (const auto& entry : entries) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    Bench bench(context.get());
    std::mt19937_64 rng(entry.seed);
    bench.reset(3);
    try {
      entry.run(bench, rng);
    } catch (const std::exception& stop) {
      std::printf("  cycle %" PRId64 ": %s\n", bench.cycle, stop.what());
      bench.errors++;
    }
    if (bench.errors == 0) {
      total.passed++;
      std::printf("PASS %s (seed %" PRIu64 ", %" PRId64 " cycles, %zu frames)\n", entry.name,
                  entry.seed, bench.cycle, bench.frames.size());
    } else {
      total.failed++;
      std::printf("FAIL %s (seed %" PRIu64 ", %d mismatches)\n", entry.name, entry.seed,
                  bench.errors);
    }
    al_coverage_dump(context.get(), "sched");
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", total.passed, total.failed);
  return total.failed == 0 ? 0 : 1;
}
