// Pulse shaper testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Val_pulse_shaper.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

constexpr int kShapes = 2;
constexpr int kPhases = 16;
constexpr int kTaps = 32;
constexpr int kLanes = 5;
constexpr int kSamplesPerChip = 4;
constexpr int kLatency = 5;  // slot cycle to lane-bus cycle of tap 0
constexpr int kLoadCycles = 10;  // smallest gap from a load to its frame start
constexpr int kShift = 8;
constexpr uint64_t kWatchdog = 2000000;

int coef[kShapes][kPhases][kTaps];

// Read "shape phase tap value" lines; '#' starts a comment
bool load_table(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    std::printf("error: cannot open %s\n", path.c_str());
    return false;
  }
  bool seen[kShapes][kPhases][kTaps] = {};
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    int shape, phase, tap, value;
    if (!(fields >> shape)) continue;
    if (!(fields >> phase >> tap >> value) || shape < 0 || shape >= kShapes || phase < 0 ||
        phase >= kPhases || tap < 0 || tap >= kTaps || value < -512 || value > 511) {
      std::printf("error: %s:%d: cannot parse\n", path.c_str(), number);
      return false;
    }
    coef[shape][phase][tap] = value;
    seen[shape][phase][tap] = true;
  }
  for (int s = 0; s < kShapes; s++)
    for (int p = 0; p < kPhases; p++)
      for (int t = 0; t < kTaps; t++)
        if (!seen[s][p][t]) {
          std::printf("error: %s: entry %d %d %d missing\n", path.c_str(), s, p, t);
          return false;
        }
  return true;
}

struct Config {
  int shape = 0;
  int phase = 0;
  int gain = 0;
};

// Inputs of one cycle
struct CycleIn {
  bool reset = false;
  bool load = false;
  Config cfg;
  std::array<int, kLanes> slots{};
  bool frame_start = false;
  bool rmarker = false;
  int rmarker_lane = 0;
  bool last = false;
  int last_lane = 0;
  bool last_parity = false;
  bool cw_en = false;
  int cw_sample = 0;
};

// Expected outputs of one cycle
struct CycleOut {
  std::array<int, kLanes> dac{};
  bool rmarker = false;
  int rmarker_lane = 0;
  bool last_tap = false;
  bool last_parity = false;
};

// Output formula of the interface specification, on absolute sample indices
class Reference {
 public:
  // Apply one cycle of inputs and return the outputs expected in that cycle
  CycleOut step(uint64_t cycle, const CycleIn& in) {
    CycleOut out;
    if (in.reset) {
      // The first reset cycle still shows the registers of the cycle before
      if (!in_reset_) out = outputs(cycle);
      in_reset_ = true;
      chips_.clear();
      flags_.clear();
      pending_valid_ = false;
      frame_valid_ = false;
      cw_prev_ = false;
      return out;
    }
    in_reset_ = false;

    // Configuration and chips of this cycle
    if (in.frame_start) {
      if (!pending_valid_) error_ = true;
      frame_ = pending_;
      frame_valid_ = true;
      pending_valid_ = false;
      frame_id_++;
    }
    if (in.load) {
      pending_ = in.cfg;
      pending_valid_ = true;
    }
    for (int l = 0; l < kLanes; l++) {
      if (in.slots[l] != 0) {
        if (!frame_valid_) error_ = true;
        chips_[5 * cycle + l] = Chip{in.slots[l], frame_id_, frame_};
      }
    }
    if (in.rmarker) flags_[cycle + kLatency].push_back({0, in.rmarker_lane, false});
    if (in.last) {
      const uint64_t tap31 = 5 * cycle + in.last_lane + (kTaps - 1);
      flags_[tap31 / kLanes + kLatency].push_back({1, 0, in.last_parity});
    }

    out = outputs(cycle);
    cw_prev_ = in.cw_en;
    cw_value_ = in.cw_sample;

    // Drop chips that no longer reach the lane bus
    if (cycle > kLatency + 16) {
      const uint64_t oldest = 5 * (cycle - kLatency - 16);
      while (!chips_.empty() && chips_.begin()->first < oldest) chips_.erase(chips_.begin());
    }
    return out;
  }

  // Samples and flags on the lane bus in this cycle
  CycleOut outputs(uint64_t cycle) {
    CycleOut out;
    if (cycle >= kLatency) {
      for (int l = 0; l < kLanes; l++) out.dac[l] = sample(5 * (cycle - kLatency) + l);
    }
    auto found = flags_.find(cycle);
    if (found != flags_.end()) {
      for (const Flag& f : found->second) {
        if (f.kind == 0) {
          out.rmarker = true;
          out.rmarker_lane = f.lane;
        } else {
          out.last_tap = true;
          out.last_parity = f.parity;
        }
      }
      flags_.erase(found);
    }

    // The CW sample of the cycle before replaces every lane, flags stay
    if (cw_prev_) {
      out.dac.fill(cw_value_);
      cw_cycles_++;
    }
    return out;
  }

  int sample(uint64_t s) {
    int64_t acc = 0;
    int gain = 0;
    int owner = -1;
    for (int j = 0; j < kTaps; j++) {
      if (s < static_cast<uint64_t>(j)) break;
      auto it = chips_.find(s - j);
      if (it == chips_.end()) continue;
      const Chip& c = it->second;
      if (owner >= 0 && owner != c.frame) error_ = true;  // frames overlap on the bus
      owner = c.frame;
      gain = c.cfg.gain;
      acc += static_cast<int64_t>(coef[c.cfg.shape][c.cfg.phase][j]) * c.value;
    }
    const int64_t unclamped = (acc * gain + (1 << (kShift - 1))) >> kShift;
    if (gain == 63) {
      max_acc_ = std::max<int64_t>(max_acc_, std::llabs(acc));
      max_sample_ = std::max<int64_t>(max_sample_, std::llabs(unclamped));
    }
    if (unclamped > 127 || unclamped < -128) clamped_++;
    return static_cast<int>(std::clamp<int64_t>(unclamped, -128, 127));
  }

  bool error() const { return error_; }
  int64_t max_acc() const { return max_acc_; }
  int64_t max_sample() const { return max_sample_; }
  int64_t clamped() const { return clamped_; }
  int64_t cw_cycles() const { return cw_cycles_; }
  void clear_stats() {
    max_acc_ = 0;
    max_sample_ = 0;
    clamped_ = 0;
  }

 private:
  struct Chip {
    int value;
    int frame;
    Config cfg;
  };
  struct Flag {
    int kind;
    int lane;
    bool parity;
  };
  std::map<uint64_t, Chip> chips_;
  std::map<uint64_t, std::vector<Flag>> flags_;
  Config pending_;
  Config frame_;
  bool pending_valid_ = false;
  bool frame_valid_ = false;
  bool in_reset_ = false;
  bool cw_prev_ = false;
  int cw_value_ = 0;
  int64_t cw_cycles_ = 0;
  int frame_id_ = 0;
  bool error_ = false;
  int64_t max_acc_ = 0;
  int64_t max_sample_ = 0;
  int64_t clamped_ = 0;
};

// Cycle-by-cycle input schedule of one test
class Schedule {
 public:
  CycleIn& at(uint64_t cycle) {
    if (cycle >= cycles_.size()) cycles_.resize(cycle + 1);
    return cycles_[cycle];
  }
  uint64_t size() const { return cycles_.size(); }
  const CycleIn& get(uint64_t cycle) const { return cycles_[cycle]; }

  // Place a frame whose first chip is sample 5*start_cycle+start_lane
  // and return the cycle of its last chip.
  uint64_t frame(const Config& cfg, uint64_t load_cycle, uint64_t start_cycle, int start_lane,
                 const std::vector<int>& chips, size_t rmarker_index, bool parity) {
    CycleIn& load = at(load_cycle);
    load.load = true;
    load.cfg = cfg;
    at(start_cycle).frame_start = true;
    const uint64_t first = 5 * start_cycle + start_lane;
    uint64_t last_cycle = start_cycle;
    for (size_t n = 0; n < chips.size(); n++) {
      const uint64_t x = first + kSamplesPerChip * n;
      CycleIn& c = at(x / kLanes);
      const int lane = static_cast<int>(x % kLanes);
      c.slots[lane] = chips[n];
      if (n == rmarker_index) {
        c.rmarker = true;
        c.rmarker_lane = lane;
      }
      if (n + 1 == chips.size()) {
        c.last = true;
        c.last_lane = lane;
        c.last_parity = parity;
        last_cycle = x / kLanes;
        last_sample_ = x;
      }
    }
    return last_cycle;
  }

  // First start cycle that keeps the previous frame out of the new one's window
  uint64_t earliest_start() const { return (last_sample_ + 32 + 4) / kLanes; }

  void reset(uint64_t from, uint64_t cycles) {
    for (uint64_t c = from; c < from + cycles; c++) at(c).reset = true;
  }

  // Override cycles from to from+cycles-1, one sample per cycle
  void cw(uint64_t from, uint64_t cycles, const std::vector<int>& samples) {
    for (uint64_t c = 0; c < cycles; c++) {
      CycleIn& in = at(from + c);
      in.cw_en = true;
      in.cw_sample = samples[c % samples.size()];
    }
  }

 private:
  std::vector<CycleIn> cycles_;
  uint64_t last_sample_ = 0;
};

// Chip patterns
std::vector<int> dense_burst(std::mt19937& rng, int n) {
  std::vector<int> v(n);
  for (int& c : v) c = (rng() & 1) ? 1 : -1;
  return v;
}

std::vector<int> spaced(std::mt19937& rng, int n, int every) {
  std::vector<int> v(n, 0);
  for (int i = 0; i < n; i += every) v[i] = (rng() & 1) ? 1 : -1;
  return v;
}

std::vector<int> ternary(std::mt19937& rng, int n) {
  std::vector<int> v(n);
  for (int& c : v) c = static_cast<int>(rng() % 3) - 1;
  return v;
}

// Mixed frame: sparse, burst and random sections
std::vector<int> mixed(std::mt19937& rng, int n) {
  std::vector<int> v;
  while (static_cast<int>(v.size()) < n) {
    std::vector<int> part;
    switch (rng() % 4) {
      case 0: part = spaced(rng, 16 + rng() % 32, 4); break;
      case 1: part = spaced(rng, 16 + rng() % 32, 8); break;
      case 2: part = dense_burst(rng, 4 + rng() % 28); break;
      default: part = ternary(rng, 4 + rng() % 28); break;
    }
    v.insert(v.end(), part.begin(), part.end());
  }
  v.resize(n);
  if (v.front() == 0) v.front() = 1;
  return v;
}

// Burst that drives one output sample of grid offset r to its largest magnitude
std::vector<int> worst_burst(const Config& cfg, int r, int sign) {
  std::vector<int> v(kTaps / kSamplesPerChip);
  for (int n = 0; n < static_cast<int>(v.size()); n++) {
    const int tap = r + kSamplesPerChip * (static_cast<int>(v.size()) - 1 - n);
    const int c = coef[cfg.shape][cfg.phase][tap];
    v[n] = (c < 0 ? -sign : sign);
  }
  return v;
}

class Harness {
 public:
  Harness(VerilatedContext* ctx) : dut_(new Val_pulse_shaper(ctx)) {}
  ~Harness() { dut_->final(); }

  // Run a schedule, check every output, return the number of mismatches
  int run(const Schedule& sched, Reference& ref, uint64_t tail) {
    int errors = 0;
    const uint64_t total = sched.size() + tail;
    for (uint64_t n = 0; n < total; n++) {
      if (cycle_ >= kWatchdog) {
        std::printf("error: watchdog at cycle %llu\n", static_cast<unsigned long long>(cycle_));
        return errors + 1;
      }
      const CycleIn in = n < sched.size() ? sched.get(n) : CycleIn{};
      drive(in);
      dut_->i_clk = 0;
      dut_->eval();
      const CycleOut exp = ref.step(n, in);
      // Nothing is defined before the first clock edge after power-up
      if (cycle_ > 0) errors += compare(n, exp);
      dut_->i_clk = 1;
      dut_->eval();
      cycle_++;
    }
    if (ref.error()) {
      std::printf("error: schedule breaks the shaper's input rules\n");
      errors++;
    }
    return errors;
  }

 private:
  // Fields without their flag carry noise, which the shaper must ignore
  void drive(const CycleIn& in) {
    const uint32_t noise = noise_();
    dut_->i_rst_n = !in.reset;
    dut_->i_load = in.load;
    dut_->i_phase = in.load ? in.cfg.phase : noise & 15;
    dut_->i_shape = in.load ? in.cfg.shape : (noise >> 4) & 1;
    dut_->i_gain = in.load ? in.cfg.gain : (noise >> 5) & 63;
    dut_->i_cw_en = in.cw_en;
    dut_->i_cw_sample = in.cw_en ? (in.cw_sample & 0xff) : (noise >> 18) & 0xff;
    uint32_t slots = 0;
    for (int l = 0; l < kLanes; l++) slots |= (static_cast<uint32_t>(in.slots[l]) & 3u) << (2 * l);
    dut_->i_slots = slots;
    dut_->i_frame_start = in.frame_start;
    dut_->i_rmarker = in.rmarker;
    dut_->i_rmarker_lane = in.rmarker ? in.rmarker_lane : (noise >> 11) % kLanes;
    dut_->i_last = in.last;
    dut_->i_last_lane = in.last ? in.last_lane : (noise >> 14) % kLanes;
    dut_->i_last_parity = in.last ? in.last_parity : (noise >> 17) & 1;
  }

  int compare(uint64_t n, const CycleOut& exp) {
    int errors = 0;
    const uint64_t dac = dut_->o_dac;
    for (int l = 0; l < kLanes; l++) {
      const int got = static_cast<int8_t>((dac >> (8 * l)) & 0xff);
      if (got != exp.dac[l]) {
        errors++;
        if (reported_++ < 10)
          std::printf("  cycle %llu lane %d: sample %d, expected %d\n",
                      static_cast<unsigned long long>(n), l, got, exp.dac[l]);
      }
    }
    const bool rm = dut_->o_rmarker;
    const int rm_lane = dut_->o_rmarker_lane;
    if (rm != exp.rmarker || rm_lane != exp.rmarker_lane) {
      errors++;
      if (reported_++ < 10)
        std::printf("  cycle %llu: rmarker %d lane %d, expected %d lane %d\n",
                    static_cast<unsigned long long>(n), rm, rm_lane, exp.rmarker,
                    exp.rmarker_lane);
    }
    const bool lt = dut_->o_last_tap;
    const bool lp = dut_->o_last_tap_parity;
    if (lt != exp.last_tap || lp != exp.last_parity) {
      errors++;
      if (reported_++ < 10)
        std::printf("  cycle %llu: last tap %d parity %d, expected %d parity %d\n",
                    static_cast<unsigned long long>(n), lt, lp, exp.last_tap, exp.last_parity);
    }
    return errors;
  }

  std::unique_ptr<Val_pulse_shaper> dut_;
  std::mt19937 noise_{7};
  uint64_t cycle_ = 0;
  int reported_ = 0;
};

int passed = 0;
int failed = 0;

void report(bool ok, const std::string& name) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  std::fflush(stdout);
  (ok ? passed : failed)++;
}

// Run one schedule from a fresh reference and report it
bool run_test(Harness& h, const Schedule& s, const std::string& name, Reference* keep = nullptr) {
  Reference local;
  Reference& ref = keep ? *keep : local;
  const int errors = h.run(s, ref, 40);
  report(errors == 0, name);
  return errors == 0;
}

// Opening reset of every schedule
constexpr uint64_t kResetCycles = 4;

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  std::string table = "dv/tests/cases/coef_rom.txt";
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+coef_table=", 0) == 0) table = arg.substr(12);
  }
  std::printf("reading %s\n", table.c_str());
  if (!load_table(table)) {
    std::printf("0 passed, 1 failed\n");
    return 1;
  }
  Harness h(ctx.get());
  std::mt19937 rng(20261220);
  const int gains[] = {0, 1, 32, 63};

  // Every shape, phase and gain on a mixed frame
  {
    std::printf("-- shapes, phases and gains\n");
    for (int shape = 0; shape < kShapes; shape++) {
      for (int gain : gains) {
        Schedule s;
        s.reset(0, kResetCycles);
        uint64_t load = kResetCycles + 2;
        uint64_t start = load + kLoadCycles + rng() % 20;
        for (int phase = 0; phase < kPhases; phase++) {
          const Config cfg{shape, phase, gain};
          const int lane = static_cast<int>(rng() % kLanes);
          const auto chips = mixed(rng, 48 + rng() % 64);
          const uint64_t last =
              s.frame(cfg, load, start, lane, chips, rng() % chips.size(), rng() & 1);
          load = last - rng() % 4;
          start = std::max(s.earliest_start() + rng() % 8, load + kLoadCycles);
        }
        run_test(h, s,
                 "shape " + std::to_string(shape) + " gain " + std::to_string(gain) +
                     ", phases 0 to 15");
      }
    }
  }

  // Worst chip patterns at full gain
  {
    std::printf("-- largest samples at gain 63\n");
    for (int shape = 0; shape < kShapes; shape++) {
      Reference ref;
      Schedule s;
      s.reset(0, kResetCycles);
      uint64_t load = kResetCycles + 2;
      uint64_t start = load + kLoadCycles;
      for (int phase = 0; phase < kPhases; phase++) {
        for (int r = 0; r < kSamplesPerChip; r++) {
          for (int sign : {1, -1}) {
            const Config cfg{shape, phase, 63};
            const auto chips = worst_burst(cfg, r, sign);
            const uint64_t last = s.frame(cfg, load, start, static_cast<int>(rng() % kLanes),
                                          chips, 0, false);
            load = last;
            start = std::max(s.earliest_start(), load + kLoadCycles);
          }
        }
      }
      const bool ok = run_test(h, s, "shape " + std::to_string(shape) + " worst patterns", &ref);
      std::printf("  shape %d: largest |A| %lld, largest |sample| %lld, clamped samples %lld\n",
                  shape, static_cast<long long>(ref.max_acc()),
                  static_cast<long long>(ref.max_sample()), static_cast<long long>(ref.clamped()));
      report(ok && ref.clamped() == 0 && ref.max_sample() <= 127,
             "shape " + std::to_string(shape) + " gain 63 never saturates");
    }
  }

  // Dense random bursts at full gain
  {
    std::printf("-- dense bursts at gain 63\n");
    Reference ref;
    Schedule s;
    s.reset(0, kResetCycles);
    uint64_t load = kResetCycles + 2;
    uint64_t start = load + kLoadCycles;
    for (int n = 0; n < 64; n++) {
      const Config cfg{n % kShapes, static_cast<int>(rng() % kPhases), 63};
      const auto chips = dense_burst(rng, 64 + rng() % 64);
      const uint64_t last =
          s.frame(cfg, load, start, static_cast<int>(rng() % kLanes), chips, rng() % 64, n & 1);
      load = last - rng() % 8;
      start = std::max(s.earliest_start() + rng() % 4, load + kLoadCycles);
    }
    const bool ok = run_test(h, s, "dense bursts", &ref);
    report(ok && ref.clamped() == 0, "dense bursts never clamp (largest |sample| " +
                                         std::to_string(ref.max_sample()) + ")");
  }

  // Back-to-back frames with every field changed, at the smallest gap
  {
    std::printf("-- back-to-back frames\n");
    Schedule s;
    s.reset(0, kResetCycles);
    uint64_t load = kResetCycles + 2;
    uint64_t start = load + kLoadCycles;
    for (int n = 0; n < 40; n++) {
      const Config cfg{n % kShapes, (n * 7 + 3) % kPhases, gains[n % 4] == 0 ? 17 : gains[n % 4]};
      const auto chips = mixed(rng, 40 + rng() % 40);
      const uint64_t last = s.frame(cfg, load, start, static_cast<int>(rng() % kLanes), chips,
                                    rng() % chips.size(), n & 1);
      // Load the next row while this frame is still on the lane bus
      load = last - kLoadCycles - 2;
      start = s.earliest_start();
    }
    run_test(h, s, "back-to-back frames, shape, phase and gain changed");
  }

  // Replaced load: only the last load before a start counts
  {
    std::printf("-- replaced loads\n");
    Schedule s;
    s.reset(0, kResetCycles);
    uint64_t start = kResetCycles + 40;
    for (int n = 0; n < 8; n++) {
      const Config unused{1 - n % 2, static_cast<int>(rng() % kPhases), 5};
      CycleIn& early = s.at(start - 30 + rng() % 8);
      early.load = true;
      early.cfg = unused;
      const Config cfg{n % 2, static_cast<int>(rng() % kPhases), 40 + n};
      const auto chips = mixed(rng, 64);
      const uint64_t last = s.frame(cfg, start - kLoadCycles - 1 - rng() % 10, start,
                                    static_cast<int>(rng() % kLanes), chips, 3, false);
      start = std::max(s.earliest_start(), last + 40);
    }
    run_test(h, s, "a later load replaces an unused one");
  }

  // Second load at every point of a copy in progress
  {
    std::printf("-- load during a copy\n");
    Schedule s;
    s.reset(0, kResetCycles);
    uint64_t start = kResetCycles + 40;
    for (int gap = 0; gap <= kLoadCycles + 3; gap++) {
      const Config cfg{gap % 2, (gap * 5) % kPhases, 63 - gap};
      const Config first{1 - gap % 2, (gap * 11 + 1) % kPhases, 9};
      const uint64_t load = start - kLoadCycles - 3 - static_cast<uint64_t>(gap);
      CycleIn& early = s.at(load - 1 - static_cast<uint64_t>(gap));
      early.load = true;
      early.cfg = first;
      const auto chips = dense_burst(rng, 40);
      const uint64_t last =
          s.frame(cfg, load, start, static_cast<int>(rng() % kLanes), chips, 1, gap & 1);
      start = std::max(s.earliest_start(), last + 2 * kLoadCycles + 20);
    }
    run_test(h, s, "load restarted at every cycle of a copy");
  }

  // Flag timing on every lane
  {
    std::printf("-- RMARKER and last-tap lanes\n");
    Schedule s;
    s.reset(0, kResetCycles);
    uint64_t load = kResetCycles + 2;
    uint64_t start = load + kLoadCycles;
    for (int n = 0; n < 25; n++) {
      const Config cfg{n % 2, n % kPhases, 63};
      // Start lanes and lengths walk the RMARKER and the last chip over all lanes
      const int lane = n % kLanes;
      const auto chips = spaced(rng, 20 + n / kLanes, 1);
      const uint64_t last =
          s.frame(cfg, load, start, lane, chips, static_cast<size_t>(n) % chips.size(), n & 1);
      load = last;
      start = std::max(s.earliest_start() + static_cast<uint64_t>(n % 3), load + kLoadCycles);
    }
    run_test(h, s, "RMARKER and last-tap cycle and lane");
  }

  // Reset in mid-frame, then a load in the first cycle after it
  {
    std::printf("-- reset in mid-frame\n");
    for (int n = 0; n < 6; n++) {
      Schedule s;
      s.reset(0, kResetCycles);
      const Config cfg{n % 2, static_cast<int>(rng() % kPhases), 63};
      const uint64_t start = kResetCycles + kLoadCycles + 3;
      const auto chips = mixed(rng, 200);
      const uint64_t last =
          s.frame(cfg, kResetCycles + 1, start, static_cast<int>(rng() % kLanes), chips, 100, true);

      // Cut the frame in its chips, or in its tail with the last tap still
      // in flight, as the whole chip path is reset with it
      const bool in_tail = n >= 3;
      const uint64_t cut =
          in_tail ? last + 1 + static_cast<uint64_t>(3 * (n - 3)) : start + 20 + rng() % 100;
      const uint64_t length = 1 + static_cast<uint64_t>(n % 3) * 2;
      for (uint64_t c = cut; c < s.size(); c++) s.at(c) = CycleIn{};
      s.reset(cut, length);

      const Config next{1 - n % 2, static_cast<int>(rng() % kPhases), 32 + n};
      const uint64_t after = cut + length;
      s.frame(next, after, after + kLoadCycles + (n % 2) * 7, static_cast<int>(rng() % kLanes),
              mixed(rng, 80), 10, false);
      run_test(h, s,
               "reset of " + std::to_string(length) + " cycles in " +
                   (in_tail ? "the tail" : "mid-frame") + ", load right after");
    }
  }

  // Long random run
  {
    std::printf("-- random frames\n");
    Schedule s;
    s.reset(0, kResetCycles);
    uint64_t load = kResetCycles + 1 + rng() % 3;
    uint64_t start = load + kLoadCycles + rng() % 50;
    for (int n = 0; n < 300; n++) {
      const Config cfg{static_cast<int>(rng() % kShapes), static_cast<int>(rng() % kPhases),
                       static_cast<int>(rng() % 64)};
      const auto chips = mixed(rng, 16 + rng() % 200);
      const uint64_t last = s.frame(cfg, load, start, static_cast<int>(rng() % kLanes), chips,
                                    rng() % chips.size(), rng() & 1);
      load = last - rng() % 10;
      start = std::max(s.earliest_start() + rng() % 30, load + kLoadCycles + rng() % 20);
    }
    run_test(h, s, "300 random frames");
  }

  // CW override, alone, over frames and through a reset
  {
    std::printf("-- CW override\n");
    const std::vector<int> edges = {-128, 127, 0, -1, 1, 85, -86};
    auto cw_samples = [&](uint64_t n) {
      std::vector<int> v(n);
      if (rng() & 1) {
        v.assign(n, edges[rng() % edges.size()]);
      } else {
        for (int& x : v) x = static_cast<int>(rng() % 256) - 128;
      }
      return v;
    };

    // Runs of one to 24 cycles, back to back or with short gaps, on an idle bus
    {
      Reference ref;
      Schedule s;
      s.reset(0, kResetCycles);
      uint64_t at = kResetCycles + 1;
      for (int n = 0; n < 60; n++) {
        const uint64_t length = 1 + rng() % 24;
        s.cw(at, length, cw_samples(length));
        at += length + rng() % 4;
      }
      const bool ok = run_test(h, s, "CW runs on an idle bus", &ref);
      std::printf("  %lld override cycles checked\n", static_cast<long long>(ref.cw_cycles()));
      report(ok && ref.cw_cycles() > 0, "CW runs exercised the override");
    }

    // Runs that land on frame starts, RMARKERs and last taps
    {
      Reference ref;
      Schedule s;
      s.reset(0, kResetCycles);
      uint64_t load = kResetCycles + 2;
      uint64_t start = load + kLoadCycles + rng() % 10;
      for (int n = 0; n < 40; n++) {
        const Config cfg{static_cast<int>(rng() % kShapes), static_cast<int>(rng() % kPhases),
                         static_cast<int>(rng() % 64)};
        const auto chips = mixed(rng, 24 + rng() % 120);
        const uint64_t last = s.frame(cfg, load, start, static_cast<int>(rng() % kLanes), chips,
                                      rng() % chips.size(), n & 1);
        const uint64_t span = last + 10 - start;
        const uint64_t length = 1 + rng() % 16;
        s.cw(start - 3 + rng() % span, length, cw_samples(length));
        load = last - rng() % 6;
        start = std::max(s.earliest_start() + rng() % 12, load + kLoadCycles);
      }
      const bool ok = run_test(h, s, "CW runs over frames, flags unaffected", &ref);
      report(ok && ref.cw_cycles() > 0, "CW over frames exercised the override");
    }

    // Reset wins over the override, which resumes the cycle after it is seen again
    {
      Schedule s;
      s.reset(0, kResetCycles);
      const uint64_t from = kResetCycles + 2;
      s.cw(from, 40, cw_samples(40));
      s.reset(from + 10, 3);
      s.reset(from + 20, 1);
      s.cw(from + 30, 1, {-128});
      s.reset(from + 31, 2);
      run_test(h, s, "reset during the override");
    }
  }

  al_coverage_dump(ctx.get(), "shaper");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
