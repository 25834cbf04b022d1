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

// Descriptor fields that reach the scheduler
struct Desc {
  bool immediate = false;
  uint64_t sched_time = 0;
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
    mask_until_ = -1;
    time = 0;
    for (auto& f : frames) f.tail_done = true;
  }

  // The model's view of an enable in the current cycle
  bool enable(int e) const {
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
    d->i_arm = pending_arm_;
    const Desc& a = pending_desc_;
    d->i_timing = a.immediate ? 0 : 1;
    d->i_sched_time = a.sched_time;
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
    uint64_t t_first;
    if (f.desc.immediate) {
      t_first = (t_dec + min_d) & kMask;
      f.t_r = (t_first + span_units(f.desc.preamble)) & kMask;
      f.late = false;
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
  std::array<bool, 5> lanes_seen_{};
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
      if (b.last().lane != lane || b.last().phase != phase) {
        std::printf("  bench placed lane %d phase %d, wanted %d %d\n", b.last().lane,
                    b.last().phase, lane, phase);
        b.errors++;
      }
      b.drain();
    }
  }
  for (int lane = 0; lane < 5; lane++) {
    if (!b.lane_seen(lane)) {
      std::printf("  lane %d never started\n", lane);
      b.errors++;
    }
  }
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
  };
  for (uint64_t seed = 101; seed <= 106; seed++) {
    entries.push_back({"random traffic", random_traffic, seed});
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
