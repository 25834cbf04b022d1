// Slot sequence and slot timer testbench

#include <chrono>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <vector>

#include "Val_slot_tb.h"
#include "verilated.h"

#include "../cov/coverage_dump.h"

namespace {

constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kHalf = uint64_t{1} << 39;
constexpr uint64_t kUnits = 80;
constexpr int64_t kReadyLatency = 40;
constexpr int64_t kStepLatency = 2;
constexpr int64_t kEnableLead = 64;
constexpr uint32_t kPeriodMin = 65536;
constexpr uint16_t kJitterTaps = 0xB400;
constexpr uint32_t kCountMask = (uint32_t{1} << 24) - 1;
constexpr uint32_t kPeriod100us = 3194880;
constexpr int32_t kCorr200ppm = 858994;
constexpr int64_t kLongSlots = 1000000;
constexpr int32_t kCorrMin = INT32_MIN;
constexpr int32_t kCorrMax = INT32_MAX;
constexpr uint32_t kPeriodMax = UINT32_MAX;

using Rng = std::mt19937_64;

struct Config {
  uint64_t start = 0;
  uint32_t period = kPeriodMin;
  int32_t corr = 0;
  bool jitter_en = false;
  int jitter_width = 0;
  uint16_t jitter_seed = 1;
};

// Slot k from its closed form, with the floor of a negative product rounded down
uint64_t slot_start(const Config& cfg, int64_t k) {
  const __int128 scale = __int128{1} << 32;
  const __int128 product = __int128{k} * cfg.period * cfg.corr;
  __int128 quotient = product / scale;
  if (product < 0 && product % scale != 0) quotient -= 1;
  const __int128 total = __int128{cfg.start} + __int128{k} * cfg.period + quotient;
  return uint64_t(static_cast<unsigned __int128>(total) & kTimeMask);
}

uint16_t lfsr_next(uint16_t state) {
  return uint16_t((state << 1) | __builtin_parity(state & kJitterTaps));
}

uint16_t jitter_of(const Config& cfg, uint16_t state) {
  if (!cfg.jitter_en) return 0;
  const uint32_t mask = (uint32_t{1} << cfg.jitter_width) - 1;
  return uint16_t(state & mask);
}

bool reached(uint64_t time, uint64_t start) { return ((time - start) & kTimeMask) < kHalf; }

uint16_t random_seed(Rng& rng) { return uint16_t(rng() % 0xFFFF + 1); }

Config random_config(Rng& rng) {
  Config cfg;
  cfg.start = rng() & kTimeMask;
  cfg.period = uint32_t(kPeriodMin + rng() % (uint64_t{kPeriodMax} - kPeriodMin + 1));
  cfg.corr = int32_t(uint32_t(rng()));
  cfg.jitter_en = rng() % 4 != 0;
  cfg.jitter_width = int(rng() % 17);
  cfg.jitter_seed = random_seed(rng);
  return cfg;
}

// Values a slot unit should show in one cycle
struct Outputs {
  bool ready = false;
  uint64_t start0 = 0;
  uint64_t start1 = 0;
  uint16_t jitter0 = 0;
  uint16_t jitter1 = 0;
  uint32_t count = 0;
};

// Reference for one unit, with the timer's step rule when it has a time
class SlotModel {
 public:
  void enable(const Config& cfg, int64_t cycle) {
    cfg_ = cfg;
    enabled_ = true;
    ready_at_ = cycle + kReadyLatency;
    k_ = 0;
    state0_ = cfg.jitter_seed;
    state1_ = lfsr_next(state0_);
    step_at_ = -1;
  }

  void disable() {
    enabled_ = false;
    step_at_ = -1;
  }

  bool ready(int64_t cycle) const { return enabled_ && cycle >= ready_at_; }

  void advance() {
    k_++;
    state0_ = state1_;
    state1_ = lfsr_next(state1_);
  }

  // Timer rule: the first cycle at or past S_k moves the pair SLOT_STEP_LATENCY cycles later
  bool time_rule(int64_t cycle, uint64_t time) {
    bool hit = false;
    if (ready(cycle) && step_at_ < 0 && reached(time, slot_start(cfg_, k_))) {
      step_at_ = cycle + kStepLatency - 1;
      hit = true;
    }
    if (step_at_ == cycle) {
      advance();
      step_at_ = -1;
    }
    return hit;
  }

  Outputs expect(int64_t cycle) const {
    Outputs out;
    if (!ready(cycle)) return out;
    out.ready = true;
    out.start0 = slot_start(cfg_, k_);
    out.start1 = slot_start(cfg_, k_ + 1);
    out.jitter0 = jitter_of(cfg_, state0_);
    out.jitter1 = jitter_of(cfg_, state1_);
    out.count = uint32_t(k_) & kCountMask;
    return out;
  }

  int64_t k() const { return k_; }
  const Config& config() const { return cfg_; }

 private:
  Config cfg_;
  bool enabled_ = false;
  int64_t ready_at_ = 0;
  int64_t k_ = 0;
  uint16_t state0_ = 1;
  uint16_t state1_ = 1;
  int64_t step_at_ = -1;
};

// Inputs of one cycle
struct Drive {
  bool reset = false;
  bool seq_enable = false;
  bool seq_disable = false;
  bool seq_step = false;
  bool timer_enable = false;
  bool timer_disable = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, Rng& rng)
      : context_(context), dut_(new Val_slot_tb(context)), rng_(rng),
        assert_errors_(context->errorCount()) {}

  ~Bench() { dut_->final(); }

  int errors = 0;
  int64_t cycle = 0;
  uint64_t time = 0;
  int64_t timer_hits = 0;
  SlotModel seq;
  SlotModel timer;

  void set_watchdog(int64_t cycles) { watchdog_ = cycle + cycles; }

  // Run one clock cycle with every output checked
  void step(const Drive& in, const Config& cfg = Config()) {
    if (cycle >= watchdog_) throw std::runtime_error("watchdog expired");
    auto* d = dut_.get();
    const bool enable = in.seq_enable || in.timer_enable;

    // The configuration is valid in an enable cycle only, so it is noise otherwise
    d->i_rst_n = !in.reset;
    d->i_seq_enable = in.seq_enable;
    d->i_seq_disable = in.seq_disable;
    d->i_seq_step = in.seq_step;
    d->i_timer_enable = in.timer_enable;
    d->i_timer_disable = in.timer_disable;
    d->i_time = time;
    d->i_start = enable ? cfg.start : (rng_() & kTimeMask);
    d->i_period = enable ? cfg.period : uint32_t(rng_());
    d->i_corr = enable ? uint32_t(cfg.corr) : uint32_t(rng_());
    d->i_jitter_en = enable ? cfg.jitter_en : (rng_() & 1);
    d->i_jitter_width = enable ? cfg.jitter_width : int(rng_() % 32);
    d->i_jitter_seed = enable ? cfg.jitter_seed : uint16_t(rng_());
    d->i_clk = 0;
    tick();

    if (checked_) {
      compare("seq", seq.expect(cycle), read_seq());
      compare("timer", timer.expect(cycle), read_timer());
    }

    // Model the commands of this cycle
    if (in.reset) {
      seq.disable();
      timer.disable();
    } else {
      if (in.seq_disable) {
        seq.disable();
      } else if (in.seq_enable) {
        seq.enable(cfg, cycle);
      } else if (in.seq_step && seq.ready(cycle)) {
        seq.advance();
      }
      if (in.timer_disable) {
        timer.disable();
      } else if (in.timer_enable) {
        timer.enable(cfg, cycle);
      } else if (timer.time_rule(cycle, time)) {
        timer_hits++;
      }
    }

    d->i_clk = 1;
    tick();
    if (in.reset) checked_ = true;
    cycle++;
    time = (time + kUnits) & kTimeMask;
  }

  void idle(int64_t cycles) {
    for (int64_t i = 0; i < cycles; i++) step(Drive());
  }

  void reset(int cycles) {
    Drive in;
    in.reset = true;
    for (int i = 0; i < cycles; i++) step(in);
    timer_enabled_ = false;
  }

  // Load the system time, allowed only while the timer is off
  void load_time(uint64_t value) {
    if (timer.ready(cycle) || timer_enabled_) throw std::runtime_error("time load while the timer runs");
    time = value & kTimeMask & ~uint64_t{15};
  }

  void seq_enable(const Config& cfg) {
    Drive in;
    in.seq_enable = true;
    step(in, cfg);
  }

  void seq_disable() {
    Drive in;
    in.seq_disable = true;
    step(in);
  }

  void timer_enable(const Config& cfg) {
    Drive in;
    in.timer_enable = true;
    timer_enabled_ = true;
    step(in, cfg);
  }

  void timer_disable() {
    Drive in;
    in.timer_disable = true;
    timer_enabled_ = false;
    step(in);
  }

  // Step the sequence n times, one a cycle
  void seq_steps(int64_t n) {
    Drive in;
    in.seq_step = true;
    for (int64_t i = 0; i < n; i++) step(in);
  }

  void wait_seq_ready() {
    while (!seq.ready(cycle)) step(Drive());
  }

  Outputs read_seq() const {
    const auto* d = dut_.get();
    return Outputs{bool(d->o_seq_ready), d->o_seq_start0, d->o_seq_start1, d->o_seq_jitter0,
                   d->o_seq_jitter1, d->o_seq_count};
  }

  Outputs read_timer() const {
    const auto* d = dut_.get();
    return Outputs{bool(d->o_timer_ready), d->o_timer_start0, d->o_timer_start1,
                   d->o_timer_jitter0, d->o_timer_jitter1, d->o_timer_count};
  }

 private:
  void compare(const char* unit, const Outputs& want, const Outputs& got) {
    mismatch(unit, "ready", got.ready, want.ready);
    mismatch(unit, "count", got.count, want.count);
    mismatch(unit, "start0", got.start0, want.start0);
    mismatch(unit, "start1", got.start1, want.start1);
    mismatch(unit, "jitter0", got.jitter0, want.jitter0);
    mismatch(unit, "jitter1", got.jitter1, want.jitter1);
  }

  void mismatch(const char* unit, const char* what, uint64_t got, uint64_t want) {
    if (got == want) return;
    if (errors < 20) {
      std::printf("  cycle %" PRId64 ": %s %s got 0x%" PRIx64 " want 0x%" PRIx64 "\n", cycle, unit,
                  what, got, want);
    }
    errors++;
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

  VerilatedContext* context_;
  std::unique_ptr<Val_slot_tb> dut_;
  Rng& rng_;
  int assert_errors_;
  bool checked_ = false;
  bool timer_enabled_ = false;
  int64_t watchdog_ = 0;
};

using Scenario = std::function<void(Bench&, Rng&)>;

void expect_true(Bench& b, bool condition, const char* what) {
  if (!condition) {
    std::printf("  cycle %" PRId64 ": %s\n", b.cycle, what);
    b.errors++;
  }
}

// 10^6 slots at a 100 us period, stepped once a cycle across several 40-bit wraps
void long_run(Bench& b, Rng& rng, int32_t corr) {
  b.set_watchdog(kLongSlots + 1000);
  Config cfg;
  cfg.period = kPeriod100us;
  cfg.corr = corr;
  cfg.jitter_en = true;
  cfg.jitter_width = 16;
  cfg.jitter_seed = random_seed(rng);

  // Start a few thousand slots below the wrap
  const uint64_t below = (1000 + rng() % 4000) * uint64_t{kPeriod100us} + rng() % kPeriod100us;
  cfg.start = ((kTimeMask + 1) - below) & kTimeMask;
  std::printf("  period %" PRIu32 ", correction %+" PRId32 ", seed 0x%04x, S_0 0x%010" PRIx64 "\n",
              cfg.period, cfg.corr, cfg.jitter_seed, cfg.start);

  const auto begin = std::chrono::steady_clock::now();
  b.seq_enable(cfg);
  b.wait_seq_ready();
  int wraps = 0;
  uint64_t previous = b.read_seq().start0;
  Drive in;
  in.seq_step = true;
  for (int64_t i = 0; i < kLongSlots; i++) {
    b.step(in);
    const uint64_t start = b.read_seq().start0;
    if (start < previous) wraps++;
    previous = start;
    if ((i + 1) % 250000 == 0) {
      std::printf("  %" PRId64 " slots checked, %d mismatches\n", i + 1, b.errors);
      std::fflush(stdout);
    }
  }
  b.idle(2);
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("  %" PRId64 " slots in %.2f s, %d wraps of the 40-bit time, last start 0x%010" PRIx64
              "\n",
              b.seq.k(), seconds, wraps, slot_start(cfg, b.seq.k()));
  expect_true(b, b.seq.k() == kLongSlots, "sequence did not take every step");
  expect_true(b, wraps >= 2, "sequence crossed fewer than two wraps");
}

void long_plus(Bench& b, Rng& rng) { long_run(b, rng, kCorr200ppm); }
void long_minus(Bench& b, Rng& rng) { long_run(b, rng, -kCorr200ppm); }
void long_zero(Bench& b, Rng& rng) { long_run(b, rng, 0); }

// Enable in the first cycle after reset, then steps with random gaps
void first_cycle_enable(Bench& b, Rng& rng) {
  b.set_watchdog(20000);
  Config cfg = random_config(rng);
  b.seq_enable(cfg);
  b.wait_seq_ready();
  for (int i = 0; i < 2000; i++) {
    Drive in;
    in.seq_step = rng() % 3 != 0;
    b.step(in);
  }
  expect_true(b, b.seq.k() > 1000, "too few steps taken");
}

// Period and correction at the ends of their ranges, and every jitter width
void extreme_configs(Bench& b, Rng& rng) {
  struct Case {
    uint32_t period;
    int32_t corr;
    int width;
    bool jitter;
  };
  const std::vector<Case> cases = {
      {kPeriodMin, kCorrMin, 16, true},   {kPeriodMin, kCorrMax, 0, true},
      {kPeriodMax, kCorrMax, 1, true},    {kPeriodMax, kCorrMin, 15, true},
      {kPeriodMax, -1, 7, true},          {kPeriodMin, 1, 16, false},
      {kPeriod100us, 1, 8, true},         {kPeriod100us, -1, 16, true},
      {kPeriodMin + 1, kCorrMin + 1, 3, true},
  };
  b.set_watchdog(int64_t(cases.size() + 17) * 2200);
  for (const auto& c : cases) {
    Config cfg;
    cfg.start = rng() & kTimeMask;
    cfg.period = c.period;
    cfg.corr = c.corr;
    cfg.jitter_en = c.jitter;
    cfg.jitter_width = c.width;
    cfg.jitter_seed = random_seed(rng);
    b.seq_enable(cfg);
    b.wait_seq_ready();
    b.seq_steps(2000);
    b.seq_disable();
    b.idle(3);
  }
  for (int width = 0; width <= 16; width++) {
    Config cfg = random_config(rng);
    cfg.jitter_en = true;
    cfg.jitter_width = width;
    b.seq_enable(cfg);
    b.wait_seq_ready();
    b.seq_steps(2000);
    b.seq_disable();
  }
}

// Random configurations with random gaps, steps asked for during the warm-up too
void random_gaps(Bench& b, Rng& rng) {
  b.set_watchdog(80000);
  for (int run = 0; run < 6; run++) {
    Config cfg = random_config(rng);
    b.seq_enable(cfg);
    const int gap_max = int(rng() % 8);
    for (int i = 0; i < 8000; i++) {
      Drive in;
      in.seq_step = gap_max == 0 || rng() % (gap_max + 1) == 0;
      b.step(in);
    }
    if (rng() % 2) b.seq_disable();
  }
  expect_true(b, b.seq.k() > 500, "too few steps taken");
}

// Disable and enable at every stage of the warm-up and while running
void disable_reenable(Bench& b, Rng& rng) {
  b.set_watchdog(60000);
  const std::vector<int> points = {0, 1, 2, 17, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 300};
  for (int point : points) {
    Config cfg = random_config(rng);
    b.seq_enable(cfg);
    for (int i = 0; i < point; i++) {
      Drive in;
      in.seq_step = rng() % 2;
      b.step(in);
    }
    // Restart while enabled on odd points, stop and restart later on even ones
    Config next = random_config(rng);
    if (point % 2) {
      b.seq_enable(next);
    } else {
      b.seq_disable();
      b.idle(int64_t(rng() % 3) * int64_t(rng() % 20));
      b.seq_enable(next);
    }
    b.wait_seq_ready();
    b.seq_steps(200 + int64_t(rng() % 200));
  }
  b.seq_disable();
  b.idle(5);
  expect_true(b, !b.read_seq().ready, "ready after disable");
}

// Reset at random points, each followed by an enable in the first cycle after it
void reset_mid_sequence(Bench& b, Rng& rng) {
  b.set_watchdog(80000);
  for (int run = 0; run < 12; run++) {
    Config cfg = random_config(rng);
    b.seq_enable(cfg);
    const int64_t before_reset = int64_t(rng() % (run < 6 ? 45 : 3000));
    for (int64_t i = 0; i < before_reset; i++) {
      Drive in;
      in.seq_step = rng() % 4 != 0;
      b.step(in);
    }
    b.reset(1 + int(rng() % 3));
  }
  Config cfg = random_config(rng);
  b.seq_enable(cfg);
  b.wait_seq_ready();
  b.seq_steps(500);
}

// Timer: enable S_0 ahead by the lead or more, then let the time run through slots
void run_timer_slots(Bench& b, const Config& cfg, int slots, int64_t budget) {
  const int64_t first = b.timer_hits;
  std::printf("  S_0 0x%010" PRIx64 " at time 0x%010" PRIx64 ", period %" PRIu32 ", correction %+" PRId32
              "\n",
              cfg.start, b.time, cfg.period, cfg.corr);
  b.timer_enable(cfg);
  const int64_t limit = b.cycle + budget;
  while (b.timer.k() < slots) {
    if (b.cycle >= limit) throw std::runtime_error("timer did not reach its slots");
    b.step(Drive());
  }
  b.idle(kStepLatency + 1);
  expect_true(b, b.timer_hits - first >= slots, "timer steps not seen");
}

Config timer_config(Rng& rng, uint64_t time, uint64_t lead_cycles) {
  Config cfg = random_config(rng);
  cfg.period = uint32_t(kPeriodMin + rng() % 200000);
  cfg.start = (time + lead_cycles * kUnits + rng() % kUnits) & kTimeMask;
  return cfg;
}

// Worst-case cycles for a run of slots
int64_t timer_budget(const Config& cfg, int slots) {
  const double step = double(cfg.period) * (1.0 + double(cfg.corr) / 4294967296.0);
  return int64_t(step / kUnits * (slots + 1)) + 2000;
}

void timer_random(Bench& b, Rng& rng) {
  b.set_watchdog(1000000);
  for (int run = 0; run < 6; run++) {
    b.load_time((rng() & kTimeMask));
    const Config cfg = timer_config(rng, b.time, kEnableLead + rng() % 300);
    const int slots = 6;
    run_timer_slots(b, cfg, slots, timer_budget(cfg, slots));
    b.timer_disable();
    b.idle(2);
  }
  std::printf("  %" PRId64 " timer steps\n", b.timer_hits);
}

// Slot starts on a cycle's time, one unit after it and one unit before the next
void timer_boundaries(Bench& b, Rng& rng) {
  b.set_watchdog(400000);
  const std::vector<uint64_t> offsets = {0, 1, 15, 16, 64, 79};
  for (uint64_t offset : offsets) {
    b.load_time(rng() & kTimeMask);
    Config cfg;
    cfg.period = uint32_t(kUnits * (820 + rng() % 100) + offset);
    cfg.corr = 0;
    cfg.jitter_en = true;
    cfg.jitter_width = int(rng() % 17);
    cfg.jitter_seed = random_seed(rng);
    cfg.start = (b.time + uint64_t(kEnableLead) * kUnits + offset) & kTimeMask;
    run_timer_slots(b, cfg, 4, timer_budget(cfg, 4));
    b.timer_disable();
  }
}

// Slot starts that land just across the 40-bit wrap, before and after the time wraps
void timer_wrap(Bench& b, Rng& rng) {
  b.set_watchdog(400000);
  const std::vector<uint64_t> targets = {0, 3, 15, 16, 79, kTimeMask, kTimeMask - 64,
                                         kTimeMask + 1 - kUnits};
  for (uint64_t target : targets) {
    Config cfg;
    cfg.period = uint32_t(kPeriodMin + rng() % 50000);
    cfg.corr = int32_t(uint32_t(rng()));
    cfg.jitter_en = rng() % 2;
    cfg.jitter_width = int(rng() % 17);
    cfg.jitter_seed = random_seed(rng);

    // Slot 2 falls on the target, and the time starts well before slot 0
    cfg.start = 0;
    cfg.start = (target - slot_start(cfg, 2)) & kTimeMask;
    b.load_time((cfg.start - uint64_t(kEnableLead + 50 + rng() % 100) * kUnits) & kTimeMask);
    expect_true(b, slot_start(cfg, 2) == target, "bench wrap target");
    run_timer_slots(b, cfg, 4, timer_budget(cfg, 4));
    b.timer_disable();
  }
}

// Stop, load a new time and start again, then a reset with an enable right after it
void timer_restart(Bench& b, Rng& rng) {
  b.set_watchdog(800000);
  b.load_time(rng() & kTimeMask);
  Config cfg = timer_config(rng, b.time, kEnableLead);
  run_timer_slots(b, cfg, 3, timer_budget(cfg, 3));
  b.timer_disable();
  b.idle(4);
  expect_true(b, !b.read_timer().ready, "timer ready after disable");

  b.load_time(kTimeMask + 1 - 40 * kUnits);
  cfg = timer_config(rng, b.time, kEnableLead + 10);
  run_timer_slots(b, cfg, 3, timer_budget(cfg, 3));

  // Reset with the timer running, enable in the first cycle after it
  b.idle(int64_t(rng() % 500));
  b.reset(2);
  b.load_time(rng() & kTimeMask);
  cfg = timer_config(rng, b.time, kEnableLead);
  run_timer_slots(b, cfg, 3, timer_budget(cfg, 3));
  b.timer_disable();
}

// The bench's own LFSR must have the full period before it judges the design
void reference_lfsr(Bench& b, Rng& rng) {
  uint16_t state = random_seed(rng);
  const uint16_t seed = state;
  int period = 0;
  do {
    state = lfsr_next(state);
    period++;
  } while (state != seed && period <= 70000);
  std::printf("  reference LFSR period %d\n", period);
  expect_true(b, period == 65535, "reference LFSR period is not 65535");
}

}  // namespace

int main(int argc, char** argv) {
  struct Entry {
    const char* name;
    Scenario run;
    uint64_t seed;
  };
  const std::vector<Entry> entries = {
      {"reference LFSR", reference_lfsr, 1},
      {"enable in the first cycle after reset", first_cycle_enable, 2},
      {"10^6 slots at +200 ppm", long_plus, 3},
      {"10^6 slots at -200 ppm", long_minus, 4},
      {"10^6 slots at 0 ppm", long_zero, 5},
      {"extreme configurations", extreme_configs, 6},
      {"random step gaps", random_gaps, 7},
      {"disable and re-enable", disable_reenable, 8},
      {"reset in mid-sequence", reset_mid_sequence, 9},
      {"timer random slots", timer_random, 10},
      {"timer cycle boundaries", timer_boundaries, 11},
      {"timer 40-bit wrap", timer_wrap, 12},
      {"timer restart and reset", timer_restart, 13},
  };

  int passed = 0;
  int failed = 0;
  for (const auto& entry : entries) {
    std::printf("%s\n", entry.name);
    std::fflush(stdout);
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    Rng rng(entry.seed);
    Bench bench(context.get(), rng);
    try {
      bench.set_watchdog(100);
      bench.reset(3);
      entry.run(bench, rng);
    } catch (const std::exception& stop) {
      std::printf("  cycle %" PRId64 ": %s\n", bench.cycle, stop.what());
      bench.errors++;
    }
    if (bench.errors == 0) {
      passed++;
      std::printf("PASS %s (seed %" PRIu64 ", %" PRId64 " cycles)\n", entry.name, entry.seed,
                  bench.cycle);
    } else {
      failed++;
      std::printf("FAIL %s (seed %" PRIu64 ", %d mismatches)\n", entry.name, entry.seed,
                  bench.errors);
    }
    al_coverage_dump(context.get(), "slot");
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
