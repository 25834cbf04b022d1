// Search and acquisition testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_rx_search_tb.h"
#include "al_model.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

constexpr int kSymbolSamples = 1016;
constexpr int kSymbolChips = 508;
constexpr int kHyps = 508;
constexpr int kLanes = 5;
constexpr int kBeats = 127;
constexpr int kOffsets = 4;
constexpr int kCorrW = 14;
constexpr int kHypW = 9;
constexpr int kSampleMin = -32;
constexpr int kSampleMax = 31;
constexpr uint32_t kEnergyMax = (1u << 24) - 1;
constexpr int kVerifyDistance = 2;
constexpr uint64_t kTestScale = 16 * kHyps;
constexpr int64_t kWatchdogCycles = 6000000;

struct Cplx {
  int re = 0;
  int im = 0;
};

using Symbol = std::array<Cplx, kHyps>;
using Energies = std::vector<uint32_t>;

// Circular correlation of one symbol's chip sums with the transmitter's preamble symbol
Symbol correlate(const std::vector<Cplx>& samples, size_t first, const std::vector<int8_t>& chips) {
  std::array<Cplx, kSymbolChips> x{};
  for (int j = 0; j < kSymbolChips; j++) {
    x[j].re = samples[first + 2 * j].re + samples[first + 2 * j + 1].re;
    x[j].im = samples[first + 2 * j].im + samples[first + 2 * j + 1].im;
  }
  Symbol y{};
  for (int p = 0; p < kHyps; p++) {
    for (int i = 0; i < kSymbolChips; i++) {
      if (chips[i] == 0) continue;
      const Cplx& v = x[(p + i) % kSymbolChips];
      y[p].re += chips[i] * v.re;
      y[p].im += chips[i] * v.im;
    }
  }
  return y;
}

struct TestEvent {
  bool verify = false;
  bool pass = false;
  int hyp = 0;
  uint64_t peak = 0;
  uint64_t sum = 0;
  Energies energy;
};

struct LockEvent {
  int hyp = 0;
  uint64_t peak = 0;
  uint32_t lock_symbol = 0;
  uint32_t detect_symbol = 0;
};

std::string describe(const TestEvent& t) {
  char text[160];
  snprintf(text, sizeof text, "%s %s hyp %d peak %llu sum %llu", t.verify ? "verify" : "acquire",
           t.pass ? "pass" : "fail", t.hyp, static_cast<unsigned long long>(t.peak),
           static_cast<unsigned long long>(t.sum));
  return text;
}

std::string describe(const LockEvent& l) {
  char text[160];
  snprintf(text, sizeof text, "lock hyp %d peak %llu symbol %u detect %u", l.hyp, static_cast<unsigned long long>(l.peak),
           l.lock_symbol, l.detect_symbol);
  return text;
}

// Circular distance between two hypotheses
int hyp_distance(int a, int b) {
  int d = ((a - b) % kHyps + kHyps) % kHyps;
  return std::min(d, kHyps - d);
}

// Acquisition rules: magnitude, integration, peak metric, threshold test and verify
class AcqModel {
 public:
  void restart(int acq_symbols, int verify_symbols, int threshold) {
    acq_symbols_ = acq_symbols;
    verify_symbols_ = verify_symbols;
    threshold_ = threshold;
    idle_ = false;
    verify_ = false;
    count_ = 0;
    energy_.assign(kHyps, 0);
  }

  void stop() { idle_ = true; }

  void feed(uint32_t symbol, const Symbol& y) {
    if (idle_) return;
    if (count_ == 0) start_symbol_ = symbol;
    for (int p = 0; p < kHyps; p++) {
      uint32_t a = static_cast<uint32_t>(std::abs(y[p].re));
      uint32_t b = static_cast<uint32_t>(std::abs(y[p].im));
      uint32_t mag = std::max(a, b) + (std::min(a, b) >> 1);
      uint64_t total = (count_ == 0) ? mag : static_cast<uint64_t>(energy_[p]) + mag;
      energy_[p] = static_cast<uint32_t>(std::min<uint64_t>(total, kEnergyMax));
    }
    int target = verify_ ? verify_symbols_ : acq_symbols_;
    if (count_ == target - 1) {
      decide(symbol);
      count_ = 0;
    } else {
      count_++;
    }
  }

  const std::vector<TestEvent>& tests() const { return tests_; }
  const std::vector<LockEvent>& locks() const { return locks_; }

 private:
  void decide(uint32_t symbol) {
    TestEvent t;
    t.verify = verify_;
    uint64_t best = 0;
    int best_hyp = -1;
    uint64_t sum = 0;
    for (int p = 0; p < kHyps; p++) {
      sum += energy_[p];
      if (verify_ && hyp_distance(p, detect_hyp_) > kVerifyDistance) continue;
      if (best_hyp < 0 || energy_[p] > best) {
        best = energy_[p];
        best_hyp = p;
      }
    }
    bool above = kTestScale * best > static_cast<uint64_t>(threshold_) * sum;
    t.hyp = best_hyp;
    t.peak = best;
    t.sum = sum;
    t.energy = energy_;
    if (!verify_) {
      t.pass = above;
      if (above) {
        verify_ = true;
        detect_hyp_ = best_hyp;
        detect_symbol_ = start_symbol_;
      }
    } else {
      t.pass = above;
      verify_ = false;
      if (t.pass) {
        locks_.push_back({best_hyp, best, symbol + 1, detect_symbol_});
        idle_ = true;
      }
    }
    tests_.push_back(t);
  }

  int acq_symbols_ = 24;
  int verify_symbols_ = 8;
  int threshold_ = 0;
  bool idle_ = true;
  bool verify_ = false;
  int count_ = 0;
  uint32_t start_symbol_ = 0;
  int detect_hyp_ = 0;
  uint32_t detect_symbol_ = 0;
  Energies energy_;
  std::vector<TestEvent> tests_;
  std::vector<LockEvent> locks_;
};

// Channel: periodic preamble with a delay, carrier rotation, white noise and 6-bit quantisation
struct Channel {
  int code = 0;
  int delay = 0;          // window sample of chip 0 of a preamble symbol, modulo 1016
  double amplitude = 0;   // per sample and component
  double sigma = 0;       // noise per component
  double cycles_per_symbol = 0;
  double phase = 0;
  int64_t preamble_first = 0;
  int64_t preamble_end = INT64_MAX;
  int64_t jump_at = INT64_MAX;  // sample from which the delay is delay + jump
  int jump = 0;
};

int quantise(double v) {
  long r = std::lround(v);
  return static_cast<int>(std::clamp<long>(r, kSampleMin, kSampleMax));
}

std::vector<Cplx> make_window(std::mt19937& rng, const Channel& ch, int64_t samples) {
  std::vector<int8_t> chips = al::preamble_symbol(ch.code);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::vector<Cplx> out(static_cast<size_t>(samples));
  for (int64_t n = 0; n < samples; n++) {
    double re = ch.sigma * noise(rng);
    double im = ch.sigma * noise(rng);
    if (n >= ch.preamble_first && n < ch.preamble_end) {
      int delay = ch.delay + (n >= ch.jump_at ? ch.jump : 0);
      int64_t pos = ((n - delay) % kSymbolSamples + kSymbolSamples) % kSymbolSamples;
      int chip = chips[static_cast<size_t>(pos / 2)];
      double angle = ch.phase + 2.0 * M_PI * ch.cycles_per_symbol * static_cast<double>(n) / kSymbolSamples;
      re += ch.amplitude * chip * std::cos(angle);
      im += ch.amplitude * chip * std::sin(angle);
    }
    out[static_cast<size_t>(n)] = {quantise(re), quantise(im)};
  }
  return out;
}

std::vector<Cplx> uniform_window(std::mt19937& rng, int64_t samples) {
  std::uniform_int_distribution<int> value(kSampleMin, kSampleMax);
  std::vector<Cplx> out(static_cast<size_t>(samples));
  for (auto& s : out) s = {value(rng), value(rng)};
  return out;
}

int64_t sign_extend(uint64_t value, int width) {
  uint64_t mask = (uint64_t{1} << width) - 1;
  value &= mask;
  return (value >> (width - 1)) ? static_cast<int64_t>(value) - static_cast<int64_t>(mask) - 1
                                : static_cast<int64_t>(value);
}

struct Tally {
  int passed = 0;
  int failed = 0;
  void record(const std::string& name, bool ok) {
    printf("%s: %s\n", ok ? "PASS" : "FAIL", name.c_str());
    fflush(stdout);
    ok ? passed++ : failed++;
  }
};

// How a window ends
enum class Stop { kNone, kAbort, kRestart, kReset };

struct Plan {
  int code = 0;
  std::vector<Cplx> samples;
  int acq_symbols = 24;
  int verify_symbols = 8;
  int threshold = 24;
  int min_gap = 2;
  int max_gap = 2;
  Stop stop = Stop::kNone;
  int64_t stop_word = -1;
  bool words_after_stop = false;
  int tail = 1500;
  bool chained = false;  // the next window's restart takes the cycle after the last word
};

struct Observed {
  std::map<uint32_t, Symbol> symbols;
  std::map<uint32_t, int> beats;
  std::vector<TestEvent> tests;
  std::vector<LockEvent> locks;
  std::vector<int64_t> lock_cycles;
  std::vector<std::string> errors;
  int64_t words = 0;
  int64_t stop_cycle = -1;
  int64_t late_outputs = 0;
  std::map<uint32_t, int64_t> done_cycle;
  std::map<uint32_t, int64_t> last_beat_cycle;
  int64_t active_cycles = 0;
  int64_t reading_cycles = 0;
  int transforms = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Val_rx_search_tb>(context_);
    dut_->i_rst_n = 0;
    dut_->i_clk = 0;
    idle_inputs();
    for (int i = 0; i < 4; i++) step(nullptr);
    dut_->i_rst_n = 1;
    step(nullptr);
  }

  ~Bench() { dut_->final(); }

  std::mt19937& rng() { return rng_; }
  int64_t cycles() const { return cycles_; }
  bool watchdog_expired() const { return cycles_ > kWatchdogCycles; }

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // Run one window from restart to the end of its samples or the stop event
  Observed run(const Plan& plan) {
    Observed obs;
    dut_->i_code_index = static_cast<uint8_t>(plan.code);
    dut_->i_acq_symbols = static_cast<uint8_t>(plan.acq_symbols);
    dut_->i_verify_symbols = static_cast<uint8_t>(plan.verify_symbols);
    dut_->i_threshold = static_cast<uint8_t>(plan.threshold);
    dut_->i_direct = 0;
    dut_->i_restart = 1;
    reset_stream_state();
    step(&obs);
    dut_->i_restart = 0;

    int64_t words = static_cast<int64_t>(plan.samples.size()) / kLanes;
    for (int64_t w = 0; w < words && !watchdog_expired(); w++) {
      if (w == plan.stop_word) {
        apply_stop(plan.stop, obs);
        if (!plan.words_after_stop) break;
      }
      drive_word(plan.samples, w);
      if (obs.stop_cycle < 0) {
        obs.words = w + 1;
        int64_t complete = (w + 1) * kLanes / kSymbolSamples;
        if (complete > w * kLanes / kSymbolSamples) obs.done_cycle[static_cast<uint32_t>(complete - 1)] = cycles_;
      }
      step(&obs);
      dut_->i_word_valid = 0;
      int gap = rand_int(plan.min_gap, plan.max_gap);
      if (plan.chained && w == words - 1) gap = 1;
      for (int g = 1; g < gap; g++) step(&obs);
    }
    for (int i = 0; i < plan.tail && !watchdog_expired(); i++) step(&obs);
    return obs;
  }

  // Drive whole symbols of results straight into acquisition
  Observed run_direct(const std::vector<Symbol>& symbols, int acq_symbols, int verify_symbols, int threshold, int gap) {
    Observed obs;
    dut_->i_acq_symbols = static_cast<uint8_t>(acq_symbols);
    dut_->i_verify_symbols = static_cast<uint8_t>(verify_symbols);
    dut_->i_threshold = static_cast<uint8_t>(threshold);
    dut_->i_code_index = 0;
    dut_->i_direct = 1;
    dut_->i_restart = 1;
    reset_stream_state();
    step(&obs);
    dut_->i_restart = 0;
    for (size_t m = 0; m < symbols.size() && !watchdog_expired(); m++) {
      for (int b = 0; b < kBeats; b++) {
        uint64_t re = 0;
        uint64_t im = 0;
        for (int o = 0; o < kOffsets; o++) {
          const Cplx& v = symbols[m][4 * b + o];
          re |= (static_cast<uint64_t>(v.re) & ((1ull << kCorrW) - 1)) << (o * kCorrW);
          im |= (static_cast<uint64_t>(v.im) & ((1ull << kCorrW) - 1)) << (o * kCorrW);
        }
        dut_->i_direct_valid = 1;
        dut_->i_direct_hyp = static_cast<uint16_t>(4 * b);
        dut_->i_direct_last = b == kBeats - 1;
        dut_->i_direct_re = re;
        dut_->i_direct_im = im;
        dut_->i_direct_symbol = static_cast<uint32_t>(m);
        step(&obs);
      }
      dut_->i_direct_valid = 0;
      for (int g = 0; g < gap; g++) step(&obs);
    }
    for (int i = 0; i < 100; i++) step(&obs);
    dut_->i_direct = 0;
    return obs;
  }

  // Idle cycles with the outputs watched
  void idle(int count, Observed* obs) {
    for (int i = 0; i < count; i++) step(obs);
  }

 private:
  void idle_inputs() {
    dut_->i_abort = 0;
    dut_->i_restart = 0;
    dut_->i_word_valid = 0;
    dut_->i_direct = 0;
    dut_->i_direct_valid = 0;
    dut_->i_peek_hyp = 0;
  }

  void reset_stream_state() {
    expect_beat_ = 0;
    current_symbol_ = 0;
    in_symbol_ = false;
  }

  void drive_word(const std::vector<Cplx>& samples, int64_t w) {
    uint32_t re = 0;
    uint32_t im = 0;
    for (int l = 0; l < kLanes; l++) {
      const Cplx& s = samples[static_cast<size_t>(w * kLanes + l)];
      re |= (static_cast<uint32_t>(s.re) & 0x3F) << (6 * l);
      im |= (static_cast<uint32_t>(s.im) & 0x3F) << (6 * l);
    }
    dut_->i_word_valid = 1;
    dut_->i_word_index = static_cast<uint32_t>(w * kLanes);
    dut_->i_word_re = re;
    dut_->i_word_im = im;
  }

  void apply_stop(Stop stop, Observed& obs) {
    obs.stop_cycle = cycles_;
    if (stop == Stop::kAbort) {
      dut_->i_abort = 1;
      step(&obs);
      dut_->i_abort = 0;
    } else if (stop == Stop::kRestart) {
      dut_->i_restart = 1;
      step(&obs);
      dut_->i_restart = 0;
    } else if (stop == Stop::kReset) {
      dut_->i_rst_n = 0;
      int hold = rand_int(1, 4);
      for (int i = 0; i < hold; i++) step(&obs);
      dut_->i_rst_n = 1;
    }
    obs.stop_cycle = cycles_;
  }

  void step(Observed* obs) {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycles_++;
    if (obs) monitor(*obs);
  }

  void error(Observed& obs, const std::string& text) {
    if (obs.errors.size() < 10) obs.errors.push_back(text);
  }

  // Watch the search stream, the decision reports and the lock
  void monitor(Observed& obs) {
    if (dut_->o_transform_active) obs.active_cycles++;
    if (dut_->o_transform_reading) obs.reading_cycles++;
    bool after_stop = obs.stop_cycle >= 0;
    if (dut_->o_search_valid) {
      if (after_stop) obs.late_outputs++;
      uint32_t symbol = dut_->o_search_symbol;
      uint64_t hyps = dut_->o_search_hyps;
      int hyp0 = static_cast<int>(hyps & 0x1FF);
      if (!in_symbol_) {
        if (hyp0 != 0) error(obs, "symbol " + std::to_string(symbol) + " starts at hypothesis " + std::to_string(hyp0));
        in_symbol_ = true;
        expect_beat_ = 0;
        current_symbol_ = symbol;
        obs.transforms++;
      }
      if (symbol != current_symbol_) error(obs, "symbol index changed inside a symbol");
      if (hyp0 != 4 * expect_beat_) {
        error(obs, "symbol " + std::to_string(symbol) + " beat " + std::to_string(expect_beat_) + " carries hypothesis " +
                       std::to_string(hyp0));
      }
      for (int o = 0; o < kOffsets; o++) {
        int hyp = static_cast<int>((hyps >> (kHypW * o)) & 0x1FF);
        bool last = (dut_->o_search_lasts >> o) & 1;
        if (hyp != hyp0 + o) error(obs, "lane hypothesis mismatch");
        if (last != (expect_beat_ == kBeats - 1)) error(obs, "last flag on beat " + std::to_string(expect_beat_));
        if (hyp < kHyps) {
          Symbol& y = obs.symbols[symbol];
          y[hyp].re = static_cast<int>(sign_extend(dut_->o_search_re >> (kCorrW * o), kCorrW));
          y[hyp].im = static_cast<int>(sign_extend(dut_->o_search_im >> (kCorrW * o), kCorrW));
        }
      }
      obs.beats[symbol]++;
      expect_beat_++;
      if (expect_beat_ == kBeats) {
        in_symbol_ = false;
        obs.last_beat_cycle[symbol] = cycles_;
      }
    } else if (in_symbol_ && !after_stop) {
      error(obs, "gap inside the beats of symbol " + std::to_string(current_symbol_));
      in_symbol_ = false;
    }
    if (dut_->o_test_valid) {
      if (after_stop) obs.late_outputs++;
      TestEvent t;
      t.verify = dut_->o_test_verify;
      t.pass = dut_->o_test_pass;
      t.hyp = dut_->o_test_hyp;
      t.peak = dut_->o_test_peak;
      t.sum = dut_->o_test_sum;
      t.energy.resize(kHyps);
      for (int p = 0; p < kHyps; p++) {
        dut_->i_peek_hyp = static_cast<uint16_t>(p);
        dut_->eval();
        t.energy[p] = dut_->o_peek_energy;
      }
      obs.tests.push_back(t);
    }
    if (dut_->o_lock) {
      if (after_stop) obs.late_outputs++;
      obs.locks.push_back({static_cast<int>(dut_->o_lock_hyp), static_cast<uint64_t>(dut_->o_lock_peak),
                           dut_->o_lock_symbol, dut_->o_detect_symbol});
      obs.lock_cycles.push_back(cycles_);
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_rx_search_tb> dut_;
  std::mt19937 rng_;
  int64_t cycles_ = 0;
  int expect_beat_ = 0;
  uint32_t current_symbol_ = 0;
  bool in_symbol_ = false;
};

// Expected search results of every symbol the window completes
std::map<uint32_t, Symbol> expected_symbols(const std::vector<Cplx>& samples, int code, int64_t words) {
  std::map<uint32_t, Symbol> out;
  std::vector<int8_t> chips = al::preamble_symbol(code);
  int64_t complete = words * kLanes / kSymbolSamples;
  for (int64_t m = 0; m < complete; m++) {
    out[static_cast<uint32_t>(m)] = correlate(samples, static_cast<size_t>(m * kSymbolSamples), chips);
  }
  return out;
}

// Compare the observed symbols with the expected ones, all of them or those that were output
bool check_symbols(const Observed& obs, const std::map<uint32_t, Symbol>& expected, bool all, std::string& why) {
  int count = 0;
  for (const auto& [m, beats] : obs.beats) {
    if (beats != kBeats) {
      if (all) {
        why = "symbol " + std::to_string(m) + " has " + std::to_string(beats) + " beats";
        return false;
      }
      continue;
    }
    auto it = expected.find(m);
    if (it == expected.end()) {
      why = "unexpected symbol " + std::to_string(m);
      return false;
    }
    const Symbol& got = obs.symbols.at(m);
    for (int p = 0; p < kHyps; p++) {
      if (got[p].re != it->second[p].re || got[p].im != it->second[p].im) {
        char text[160];
        snprintf(text, sizeof text, "symbol %u hyp %d: got (%d,%d) expected (%d,%d)", m, p, got[p].re, got[p].im,
                 it->second[p].re, it->second[p].im);
        why = text;
        return false;
      }
    }
    count++;
  }
  if (all && count != static_cast<int>(expected.size())) {
    why = std::to_string(count) + " of " + std::to_string(expected.size()) + " symbols out";
    return false;
  }
  return true;
}

// Check every beat that left against its expected value, and that the first symbols left whole
bool check_partial_symbols(const Observed& obs, const std::map<uint32_t, Symbol>& expected, uint32_t whole,
                           std::string& why) {
  for (uint32_t m = 0; m < whole; m++) {
    auto it = obs.beats.find(m);
    if (it == obs.beats.end() || it->second != kBeats) {
      why = "symbol " + std::to_string(m) + " has " + std::to_string(it == obs.beats.end() ? 0 : it->second) +
            " beats";
      return false;
    }
  }
  for (const auto& [m, beats] : obs.beats) {
    auto it = expected.find(m);
    if (it == expected.end() || beats > kBeats) {
      why = "unexpected symbol " + std::to_string(m) + " with " + std::to_string(beats) + " beats";
      return false;
    }
    const Symbol& got = obs.symbols.at(m);
    for (int p = 0; p < kOffsets * beats; p++) {
      if (got[p].re != it->second[p].re || got[p].im != it->second[p].im) {
        char text[160];
        snprintf(text, sizeof text, "symbol %u hyp %d: got (%d,%d) expected (%d,%d)", m, p, got[p].re, got[p].im,
                 it->second[p].re, it->second[p].im);
        why = text;
        return false;
      }
    }
  }
  return true;
}

// Keep the expected symbols that left whole, for the acquisition model of a cut window
std::map<uint32_t, Symbol> whole_symbols(const Observed& obs, const std::map<uint32_t, Symbol>& expected) {
  std::map<uint32_t, Symbol> out;
  for (const auto& [m, y] : expected) {
    auto it = obs.beats.find(m);
    if (it != obs.beats.end() && it->second == kBeats) out[m] = y;
  }
  return out;
}

// Compare decision reports and locks with the model, which may be one decision ahead after a stop
bool check_acq(const Observed& obs, const AcqModel& model, bool stopped, std::string& why) {
  const auto& want = model.tests();
  size_t n = obs.tests.size();
  if (n > want.size() || (!stopped && n != want.size()) || (stopped && n + 1 < want.size())) {
    why = std::to_string(n) + " decisions, model " + std::to_string(want.size());
    return false;
  }
  for (size_t i = 0; i < n; i++) {
    const TestEvent& a = obs.tests[i];
    const TestEvent& b = want[i];
    if (a.verify != b.verify || a.pass != b.pass || a.hyp != b.hyp || a.peak != b.peak || a.sum != b.sum) {
      why = "decision " + std::to_string(i) + ": got " + describe(a) + ", model " + describe(b);
      return false;
    }
    for (int p = 0; p < kHyps; p++) {
      if (a.energy[p] != b.energy[p]) {
        why = "decision " + std::to_string(i) + " energy of hyp " + std::to_string(p) + ": got " +
              std::to_string(a.energy[p]) + ", model " + std::to_string(b.energy[p]);
        return false;
      }
    }
  }
  const auto& locks = model.locks();
  size_t lock_count = obs.locks.size();
  if (lock_count > locks.size() || (!stopped && lock_count != locks.size())) {
    why = std::to_string(lock_count) + " locks, model " + std::to_string(locks.size());
    return false;
  }
  for (size_t i = 0; i < lock_count; i++) {
    const LockEvent& a = obs.locks[i];
    const LockEvent& b = locks[i];
    if (a.hyp != b.hyp || a.peak != b.peak || a.lock_symbol != b.lock_symbol || a.detect_symbol != b.detect_symbol) {
      why = "got " + describe(a) + ", model " + describe(b);
      return false;
    }
  }
  return true;
}

// Feed the model with the expected symbols that the window completed, in order
AcqModel model_for(const Plan& plan, const std::map<uint32_t, Symbol>& expected) {
  AcqModel model;
  model.restart(plan.acq_symbols, plan.verify_symbols, plan.threshold);
  for (const auto& [m, y] : expected) {
    model.feed(m, y);
  }
  return model;
}

bool no_errors(const Observed& obs, std::string& why) {
  if (!obs.errors.empty()) {
    why = obs.errors.front();
    return false;
  }
  return true;
}

// Circular distance in samples between a hypothesis and the true delay
int sample_distance(int hyp, int delay) {
  int d = ((2 * hyp - delay) % kSymbolSamples + kSymbolSamples) % kSymbolSamples;
  return std::min(d, kSymbolSamples - d);
}

// Check a window that ran to its end: every symbol exact and every decision as the model makes it
bool check_window(const Plan& plan, const Observed& obs, const std::map<uint32_t, Symbol>& expected,
                  std::string& why) {
  AcqModel model = model_for(plan, expected);
  return no_errors(obs, why) && check_symbols(obs, expected, true, why) && check_acq(obs, model, false, why);
}

// Window run to its end, with its expected symbols and the verdict of check_window
struct WindowRun {
  Observed obs;
  std::map<uint32_t, Symbol> expected;
  std::string why;
  bool ok = false;
};

WindowRun run_window(Bench& bench, const Plan& plan) {
  WindowRun run;
  run.obs = bench.run(plan);
  run.expected = expected_symbols(plan.samples, plan.code, run.obs.words);
  run.ok = check_window(plan, run.obs, run.expected, run.why);
  return run;
}

// Check a window cut by a stop: the symbols that left exact and the decisions made before it
bool check_stopped_window(const Plan& plan, const Observed& obs, const std::map<uint32_t, Symbol>& expected,
                          std::string& why) {
  AcqModel model = model_for(plan, expected);
  return no_errors(obs, why) && check_symbols(obs, expected, false, why) && check_acq(obs, model, true, why);
}

// One lock, within three samples of the delay
bool locked_near(const Observed& obs, int delay) {
  return obs.locks.size() == 1 && sample_distance(obs.locks[0].hyp, delay) <= 3;
}

// Feed the model with direct symbols in order
AcqModel direct_model(const std::vector<Symbol>& symbols, int acq, int verify, int threshold) {
  AcqModel model;
  model.restart(acq, verify, threshold);
  for (size_t m = 0; m < symbols.size(); m++) model.feed(static_cast<uint32_t>(m), symbols[m]);
  return model;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
  context->fatalOnError(false);
  Tally tally;
  Bench bench(context.get(), 20260);
  auto rand_int = [&](int lo, int hi) { return bench.rand_int(lo, hi); };

  // Search against the direct correlation for every code, random full-range samples
  for (int code = 0; code < 18; code++) {
    Plan plan;
    plan.code = code;
    plan.samples = uniform_window(bench.rng(), 3 * kSymbolSamples + rand_int(0, kSymbolSamples - 1));
    plan.threshold = 255;
    plan.min_gap = 2;
    plan.max_gap = code % 3 == 0 ? 4 : 2;
    Observed obs = bench.run(plan);
    auto expected = expected_symbols(plan.samples, code, obs.words);
    std::string why;
    bool ok = no_errors(obs, why) && check_symbols(obs, expected, true, why);
    tally.record("search code " + std::to_string(code) + ", " + std::to_string(expected.size()) +
                     " symbols of random samples" + (plan.max_gap > 2 ? " with word gaps" : "") +
                     (ok ? "" : ": " + why),
                 ok);
  }

  // Search at full scale: constant extremes and the code itself at the sample limits
  {
    const int code = 7;
    std::vector<int8_t> chips = al::preamble_symbol(code);
    std::vector<Cplx> samples;
    for (int i = 0; i < kSymbolSamples; i++) samples.push_back({kSampleMin, kSampleMin});
    for (int i = 0; i < kSymbolSamples; i++) samples.push_back({kSampleMax, kSampleMin});
    for (int delay : {0, 1, 6, 513}) {
      for (int i = 0; i < kSymbolSamples; i++) {
        int pos = ((i - delay) % kSymbolSamples + kSymbolSamples) % kSymbolSamples;
        int chip = chips[pos / 2];
        int v = chip > 0 ? kSampleMax : chip < 0 ? kSampleMin : (i % 2 ? kSampleMin : kSampleMax);
        samples.push_back({v, chip > 0 ? kSampleMin : chip < 0 ? kSampleMax : 0});
      }
    }
    Plan plan;
    plan.code = code;
    plan.samples = samples;
    plan.threshold = 255;
    Observed obs = bench.run(plan);
    auto expected = expected_symbols(plan.samples, code, obs.words);
    int largest = 0;
    for (const auto& [m, y] : expected) {
      for (const Cplx& v : y) largest = std::max({largest, std::abs(v.re), std::abs(v.im)});
    }
    std::string why;
    bool ok = no_errors(obs, why) && check_symbols(obs, expected, true, why);
    tally.record("search at full scale, largest result " + std::to_string(largest) + (ok ? "" : ": " + why), ok);
  }

  // Measured schedule of the transform
  {
    Plan plan;
    plan.code = 3;
    plan.samples = uniform_window(bench.rng(), 6 * kSymbolSamples + 5);
    plan.threshold = 255;
    Observed obs = bench.run(plan);
    auto expected = expected_symbols(plan.samples, plan.code, obs.words);
    std::string why;
    bool ok = no_errors(obs, why) && check_symbols(obs, expected, true, why);
    double active = obs.transforms ? static_cast<double>(obs.active_cycles) / obs.transforms : 0;
    double reading = obs.transforms ? static_cast<double>(obs.reading_cycles) / obs.transforms : 0;
    int64_t latency = 0;
    for (const auto& [m, cycle] : obs.last_beat_cycle) {
      auto done = obs.done_cycle.find(m);
      if (done != obs.done_cycle.end()) latency = std::max(latency, cycle - done->second);
    }
    printf("transform: %.0f cycles active and %.0f cycles reading chips per symbol of 406.4 cycles, "
           "last beat %lld cycles after the symbol's last word\n",
           active, reading, static_cast<long long>(latency));
    ok = ok && active > 0 && active <= 406 && latency > 0 && latency < 2 * 406;
    tally.record("transform fits the symbol period" + (ok ? "" : ": " + why), ok);
  }

  // Window that stops inside a symbol, then a new window
  {
    Plan plan;
    plan.code = 11;
    plan.samples = uniform_window(bench.rng(), 2 * kSymbolSamples + 600);
    plan.threshold = 255;
    Observed obs = bench.run(plan);
    auto expected = expected_symbols(plan.samples, plan.code, obs.words);
    std::string why;
    bool ok = no_errors(obs, why) && check_symbols(obs, expected, true, why);
    Plan next;
    next.code = 2;
    next.samples = uniform_window(bench.rng(), 2 * kSymbolSamples);
    next.threshold = 255;
    Observed again = bench.run(next);
    auto expected_next = expected_symbols(next.samples, next.code, again.words);
    ok = ok && no_errors(again, why) && check_symbols(again, expected_next, true, why);
    tally.record("window ends inside a symbol, the next window starts clean" + (ok ? "" : ": " + why), ok);
  }

  // Acquisition of noisy preambles with a known delay and carrier offset
  struct AcqCase {
    int code;
    int delay;
    double amplitude;
    double sigma;
    double cycles;
    int acq;
    int verify;
    int threshold;
    bool must_lock;
  };
  const std::vector<AcqCase> acq_cases = {
      {0, 0, 3.0, 6.0, 0.33, 24, 8, 24, true},     {5, 1, 3.0, 6.0, -0.33, 24, 8, 24, true},
      {9, 700, 2.5, 6.0, 0.2, 24, 8, 24, true},    {17, 1015, 3.0, 8.0, -0.1, 16, 8, 24, true},
      {12, 333, 1.2, 8.0, 0.33, 24, 8, 22, false}, {3, 4, 4.0, 6.0, 0.0, 1, 1, 20, true},
      {14, 508, 3.0, 6.0, 0.25, 5, 3, 24, true},
  };
  for (const AcqCase& c : acq_cases) {
    Channel ch;
    ch.code = c.code;
    ch.delay = c.delay;
    ch.amplitude = c.amplitude;
    ch.sigma = c.sigma;
    ch.cycles_per_symbol = c.cycles;
    ch.phase = rand_int(0, 359) * M_PI / 180.0;
    Plan plan;
    plan.code = c.code;
    plan.acq_symbols = c.acq;
    plan.verify_symbols = c.verify;
    plan.threshold = c.threshold;
    plan.samples = make_window(bench.rng(), ch, static_cast<int64_t>(c.acq + c.verify + 4) * kSymbolSamples);
    auto [obs, expected, why, ok] = run_window(bench, plan);
    std::string result = obs.locks.empty() ? "no lock" : describe(obs.locks.front());
    if (ok && c.must_lock) {
      if (obs.locks.size() != 1) {
        ok = false;
        why = "expected a lock";
      } else if (sample_distance(obs.locks.front().hyp, c.delay) > 3) {
        ok = false;
        why = "lock far from delay " + std::to_string(c.delay);
      }
    }
    if (ok && !obs.locks.empty()) {
      auto last = obs.last_beat_cycle.find(obs.locks.front().lock_symbol - 1);
      if (last == obs.last_beat_cycle.end()) {
        ok = false;
        why = "no beats of the last verify symbol";
      } else {
        printf("lock %lld cycles after the last beat of the verify integration\n",
               static_cast<long long>(obs.lock_cycles.front() - last->second));
      }
    }
    char name[200];
    snprintf(name, sizeof name, "acquire code %d delay %d, amplitude %.1f sigma %.1f, N %d Nv %d thr %d: %s", c.code,
             c.delay, c.amplitude, c.sigma, c.acq, c.verify, c.threshold, result.c_str());
    tally.record(std::string(name) + (ok ? "" : ": " + why), ok);
  }

  // Random codes, delays, offsets, integration lengths and thresholds
  for (int trial = 0; trial < 8; trial++) {
    Channel ch;
    ch.code = rand_int(0, 17);
    ch.delay = rand_int(0, kSymbolSamples - 1);
    ch.amplitude = rand_int(15, 40) / 10.0;
    ch.sigma = rand_int(40, 90) / 10.0;
    ch.cycles_per_symbol = rand_int(-33, 33) / 100.0;
    ch.phase = rand_int(0, 359) * M_PI / 180.0;
    ch.preamble_first = rand_int(0, 3 * kSymbolSamples);
    Plan plan;
    plan.code = ch.code;
    plan.acq_symbols = rand_int(8, 30);
    plan.verify_symbols = rand_int(1, 16);
    plan.threshold = rand_int(24, 40);
    plan.max_gap = trial % 2 ? 3 : 2;
    plan.samples = make_window(bench.rng(), ch, static_cast<int64_t>(plan.acq_symbols + plan.verify_symbols + 8) *
                                                    kSymbolSamples);
    auto [obs, expected, why, ok] = run_window(bench, plan);
    if (ok && !obs.locks.empty() && sample_distance(obs.locks.front().hyp, ch.delay) > 3) {
      ok = false;
      why = "lock far from delay " + std::to_string(ch.delay);
    }
    char name[200];
    snprintf(name, sizeof name, "random acquisition code %d delay %d, N %d Nv %d thr %d, %zu decisions: %s", ch.code,
             ch.delay, plan.acq_symbols, plan.verify_symbols, plan.threshold, obs.tests.size(),
             obs.locks.empty() ? "no lock" : describe(obs.locks.front()).c_str());
    tally.record(std::string(name) + (ok ? "" : ": " + why), ok);
  }

  // Longest integrations
  {
    Channel ch;
    ch.code = 10;
    ch.delay = 77;
    ch.amplitude = 2.5;
    ch.sigma = 8.0;
    ch.cycles_per_symbol = 0.3;
    Plan plan;
    plan.code = ch.code;
    plan.acq_symbols = 63;
    plan.verify_symbols = 63;
    plan.threshold = 21;
    plan.samples = make_window(bench.rng(), ch, 130 * kSymbolSamples);
    auto [obs, expected, why, ok] = run_window(bench, plan);
    if (ok && !locked_near(obs, ch.delay)) {
      ok = false;
      why = "expected a lock near delay " + std::to_string(ch.delay);
    }
    tally.record("N 63 and Nv 63: " + (obs.locks.empty() ? std::string("no lock") : describe(obs.locks[0])) +
                     (ok ? "" : ": " + why),
                 ok);
  }

  // Noise alone never locks; the largest ratio seen is printed in threshold steps
  for (int run = 0; run < 3; run++) {
    Channel ch;
    ch.code = rand_int(0, 17);
    ch.sigma = 8.0;
    ch.preamble_end = 0;
    Plan plan;
    plan.code = ch.code;
    plan.threshold = 24;
    plan.samples = make_window(bench.rng(), ch, 100 * kSymbolSamples);
    auto [obs, expected, why, ok] = run_window(bench, plan);
    if (ok && !obs.locks.empty()) {
      ok = false;
      why = "locked on noise";
    }
    double ratio = 0;
    for (const TestEvent& t : obs.tests) {
      if (t.sum) ratio = std::max(ratio, static_cast<double>(kTestScale * t.peak) / static_cast<double>(t.sum));
    }
    char name[160];
    snprintf(name, sizeof name, "noise only, code %d, %zu decisions, largest peak %.1f threshold steps, no lock",
             ch.code, obs.tests.size(), ratio);
    tally.record(std::string(name) + (ok ? "" : ": " + why), ok);
  }

  // Preamble that moves between acquisition and verify: the verify fails, acquisition starts again
  {
    Channel ch;
    ch.code = 6;
    ch.delay = 100;
    ch.amplitude = 3.0;
    ch.sigma = 6.0;
    ch.jump = 40;
    ch.jump_at = 12 * kSymbolSamples;
    Plan plan;
    plan.code = ch.code;
    plan.acq_symbols = 12;
    plan.verify_symbols = 6;
    plan.samples = make_window(bench.rng(), ch, 40 * kSymbolSamples);
    auto [obs, expected, why, ok] = run_window(bench, plan);
    bool failed_verify = false;
    for (const TestEvent& t : obs.tests) failed_verify = failed_verify || (t.verify && !t.pass);
    if (ok && (!failed_verify || obs.locks.size() != 1 || sample_distance(obs.locks[0].hyp, ch.delay + ch.jump) > 3)) {
      ok = false;
      why = "expected a failed verify and a lock at the new delay";
    }
    tally.record("verify fails after the path moves, then locks at the new delay" + (ok ? "" : ": " + why), ok);
  }

  // Abort, restart and reset in the middle of an integration, then a clean window
  const std::vector<std::pair<Stop, const char*>> stops = {
      {Stop::kAbort, "abort"}, {Stop::kRestart, "restart"}, {Stop::kReset, "reset"}};
  for (const auto& [stop, label] : stops) {
    for (int trial = 0; trial < 2; trial++) {
      Channel ch;
      ch.code = rand_int(0, 17);
      ch.delay = rand_int(0, kSymbolSamples - 1);
      ch.amplitude = 3.0;
      ch.sigma = 6.0;
      Plan plan;
      plan.code = ch.code;
      plan.acq_symbols = 8;
      plan.verify_symbols = 4;
      plan.samples = make_window(bench.rng(), ch, 20 * kSymbolSamples);
      plan.stop = stop;
      plan.stop_word = trial == 0 ? rand_int(3 * 203, 7 * 203) : rand_int(8 * 203, 11 * 203);
      plan.tail = 0;
      Observed obs = bench.run(plan);
      Observed quiet;
      quiet.stop_cycle = 0;
      if (stop != Stop::kRestart) bench.idle(1500, &quiet);
      auto expected = expected_symbols(plan.samples, plan.code, obs.words);
      std::string why;
      bool ok = check_stopped_window(plan, obs, expected, why);
      if (ok && (quiet.late_outputs != 0 || !quiet.errors.empty())) {
        ok = false;
        why = "output after the " + std::string(label);
      }
      Plan next = plan;
      next.stop = Stop::kNone;
      next.stop_word = -1;
      next.tail = 1500;
      ch.delay = rand_int(0, kSymbolSamples - 1);
      next.samples = make_window(bench.rng(), ch, 14 * kSymbolSamples);
      Observed again = bench.run(next);
      auto expected_next = expected_symbols(next.samples, next.code, again.words);
      ok = ok && check_window(next, again, expected_next, why);
      if (ok && !locked_near(again, ch.delay)) {
        ok = false;
        why = "no lock in the window after the " + std::string(label);
      }
      tally.record(std::string(label) + " after " + std::to_string(plan.stop_word) + " words, " +
                       std::to_string(obs.tests.size()) + " decisions before it, then a clean window locks" +
                       (ok ? "" : ": " + why),
                   ok);
    }
  }

  // Direct beats: full-scale values, the negative limit included
  for (int trial = 0; trial < 2; trial++) {
    std::vector<Symbol> symbols(12);
    std::uniform_int_distribution<int> value(-8192, 8191);
    for (auto& y : symbols) {
      for (auto& v : y) {
        int pick = rand_int(0, 9);
        v.re = pick == 0 ? -8192 : pick == 1 ? 8191 : value(bench.rng());
        v.im = pick == 2 ? -8192 : pick == 3 ? 8191 : value(bench.rng());
      }
    }
    int threshold = trial == 0 ? rand_int(0, 15) : rand_int(16, 255);
    Observed obs = bench.run_direct(symbols, 3, 2, threshold, 300);
    AcqModel model = direct_model(symbols, 3, 2, threshold);
    std::string why;
    bool ok = no_errors(obs, why) && check_acq(obs, model, false, why);
    tally.record("direct full-scale beats, threshold " + std::to_string(threshold) + ", " +
                     std::to_string(obs.tests.size()) + " decisions" + (ok ? "" : ": " + why),
                 ok);
  }

  // Direct beats at the threshold boundary: the critical threshold passes and the next one fails
  for (int trial = 0; trial < 6; trial++) {
    const int acq = rand_int(1, 4);
    const int verify = rand_int(1, 3);
    int background = rand_int(1000, 8191);
    int centre = rand_int(0, kHyps - 1);
    std::uniform_int_distribution<int> value(-background, background);
    std::vector<Symbol> symbols(static_cast<size_t>(acq + verify));
    for (auto& y : symbols) {
      for (auto& v : y) v = {value(bench.rng()), value(bench.rng())};
      for (int d = -1; d <= 1; d++) y[(centre + d + kHyps) % kHyps] = {rand_int(0, 1) ? 8191 : -8192, 4000};
    }
    AcqModel probe = direct_model(symbols, acq, verify, 0);
    const TestEvent& first = probe.tests().front();
    int critical = static_cast<int>(std::min<uint64_t>(kTestScale * first.peak / first.sum, 254));
    bool ok = true;
    std::string why;
    for (int threshold : {critical, critical + 1}) {
      Observed obs = bench.run_direct(symbols, acq, verify, threshold, 300);
      AcqModel model = direct_model(symbols, acq, verify, threshold);
      bool want = kTestScale * first.peak > static_cast<uint64_t>(threshold) * first.sum;
      ok = ok && no_errors(obs, why) && check_acq(obs, model, false, why);
      if (ok && (obs.tests.empty() || obs.tests[0].pass != want)) {
        ok = false;
        why = "threshold " + std::to_string(threshold) + " gives the wrong outcome";
      }
    }
    tally.record("direct beats at critical threshold " + std::to_string(critical) + ", sum " +
                     std::to_string(first.sum) + (ok ? "" : ": " + why),
                 ok);
  }

  // Direct beats of equal magnitude: the lowest hypothesis wins, and the test is strict
  for (int threshold : {15, 16}) {
    std::vector<Symbol> symbols(6);
    for (auto& y : symbols) {
      for (int p = 0; p < kHyps; p++) y[p] = (p % 2) ? Cplx{-1000, 600} : Cplx{600, 1000};
    }
    Observed obs = bench.run_direct(symbols, 2, 1, threshold, 300);
    AcqModel model = direct_model(symbols, 2, 1, threshold);
    std::string why;
    bool ok = no_errors(obs, why) && check_acq(obs, model, false, why);
    bool want_lock = threshold < 16;
    if (ok && (obs.locks.size() != (want_lock ? 1u : 0u) || obs.tests.empty() || obs.tests[0].hyp != 0)) {
      ok = false;
      why = "expected hypothesis 0 and " + std::string(want_lock ? "a lock" : "no lock");
    }
    tally.record("direct flat beats at threshold " + std::to_string(threshold) + ": " +
                     (obs.locks.empty() ? std::string("no lock") : describe(obs.locks[0])) + (ok ? "" : ": " + why),
                 ok);
  }

  // Direct beats with planted peaks of three equal hypotheses: acquisition takes the lowest of the three,
  // and the verify ranks only hypotheses within two of it, across the wrap
  struct Move {
    int from;
    int to;
    bool lock;
  };
  for (const Move& mv : std::vector<Move>{{100, 102, true}, {100, 103, false}, {507, 1, true}, {506, 1, false},
                                          {0, 506, true}, {2, 507, true}, {4, 507, false}, {300, 298, true}}) {
    std::vector<Symbol> symbols(6);
    std::uniform_int_distribution<int> small(-60, 60);
    for (size_t m = 0; m < symbols.size(); m++) {
      int centre = m < 3 ? mv.from : mv.to;
      for (int p = 0; p < kHyps; p++) symbols[m][p] = {small(bench.rng()), small(bench.rng())};
      for (int d = -1; d <= 1; d++) symbols[m][(centre + d + kHyps) % kHyps] = {3000, -2000};
    }
    Observed obs = bench.run_direct(symbols, 3, 3, 24, 300);
    AcqModel model = direct_model(symbols, 3, 3, 24);
    std::string why;
    bool ok = no_errors(obs, why) && check_acq(obs, model, false, why);
    if (ok && obs.locks.size() != (mv.lock ? 1u : 0u)) {
      ok = false;
      why = "lock outcome differs from the distance rule";
    }
    tally.record("direct peak moves from " + std::to_string(mv.from) + " to " + std::to_string(mv.to) + ": " +
                     (obs.locks.empty() ? std::string("no lock") : describe(obs.locks[0])) + (ok ? "" : ": " + why),
                 ok);
  }

  // Words that go on after an abort or a reset, with no restart, are never taken
  for (Stop stop : {Stop::kAbort, Stop::kReset}) {
    const char* label = stop == Stop::kAbort ? "abort" : "reset";
    Channel ch;
    ch.code = rand_int(0, 17);
    ch.delay = rand_int(0, kSymbolSamples - 1);
    ch.amplitude = 3.0;
    ch.sigma = 6.0;
    Plan plan;
    plan.code = ch.code;
    plan.acq_symbols = 6;
    plan.verify_symbols = 4;
    plan.samples = make_window(bench.rng(), ch, 14 * kSymbolSamples);
    plan.stop = stop;
    plan.stop_word = rand_int(3 * 203, 5 * 203);
    plan.words_after_stop = true;
    Observed obs = bench.run(plan);
    auto expected = expected_symbols(plan.samples, plan.code, obs.words);
    std::string why;
    bool ok = check_stopped_window(plan, obs, expected, why);
    if (ok && obs.late_outputs != 0) {
      ok = false;
      why = std::to_string(obs.late_outputs) + " outputs from the words after the " + label;
    }
    Plan next = plan;
    next.stop = Stop::kNone;
    next.stop_word = -1;
    next.words_after_stop = false;
    ch.delay = rand_int(0, kSymbolSamples - 1);
    next.samples = make_window(bench.rng(), ch, 14 * kSymbolSamples);
    Observed again = bench.run(next);
    auto expected_next = expected_symbols(next.samples, next.code, again.words);
    ok = ok && check_window(next, again, expected_next, why);
    if (ok && !locked_near(again, ch.delay)) {
      ok = false;
      why = "no lock in the window after the " + std::string(label);
    }
    tally.record("words go on after the " + std::string(label) + " at word " + std::to_string(plan.stop_word) +
                     " with no restart: none is taken, then a clean window locks" + (ok ? "" : ": " + why),
                 ok);
  }

  // Windows back to back at the full word rate over twelve codes. Each restart takes the cycle after the
  // previous window's last word, which may complete a symbol, fall in its transform or in its readout.
  std::vector<int> codes(18);
  for (int c = 0; c < 18; c++) codes[c] = c;
  std::shuffle(codes.begin(), codes.end(), bench.rng());
  for (int chain = 0; chain < 3; chain++) {
    const int windows = 4;
    bool ok = true;
    std::string why;
    std::string summary;
    for (int w = 0; w < windows; w++) {
      const bool final_window = w == windows - 1;
      Plan plan;
      plan.code = codes[chain * windows + w];
      plan.min_gap = 2;
      plan.max_gap = 2;
      Channel ch;
      if (final_window) {
        ch.code = plan.code;
        ch.delay = rand_int(0, kSymbolSamples - 1);
        ch.amplitude = 3.0;
        ch.sigma = 6.0;
        ch.cycles_per_symbol = rand_int(-30, 30) / 100.0;
        plan.acq_symbols = rand_int(2, 4);
        plan.verify_symbols = rand_int(1, 3);
        plan.threshold = 24;
        plan.samples = make_window(bench.rng(), ch, (plan.acq_symbols + plan.verify_symbols + 3) * kSymbolSamples);
      } else {
        // End on the word that completes symbol K-1, or up to 202 words later
        const int whole = rand_int(3, 5);
        const int64_t complete_words = (static_cast<int64_t>(whole) * kSymbolSamples + kLanes - 1) / kLanes;
        const int extra = w % 3 == 0 ? 0 : w % 3 == 1 ? rand_int(1, 100) : rand_int(101, 202);
        plan.acq_symbols = rand_int(1, 2);
        plan.verify_symbols = 1;
        plan.threshold = 255;
        plan.samples = uniform_window(bench.rng(), (complete_words + extra) * kLanes);
        plan.chained = true;
        plan.tail = 0;
      }
      Observed obs = bench.run(plan);
      auto expected = expected_symbols(plan.samples, plan.code, obs.words);
      if (final_window) {
        ok = ok && check_window(plan, obs, expected, why);
        if (ok && !locked_near(obs, ch.delay)) {
          ok = false;
          why = "no lock near delay " + std::to_string(ch.delay) + " in the last window";
        }
        summary += " " + std::to_string(plan.code) + " (" + std::to_string(expected.size()) + ", " +
                   (obs.locks.empty() ? std::string("no lock") : describe(obs.locks[0])) + ")";
      } else {
        // Symbols before the last one must have left whole, and whatever left of the last one is exact
        const uint32_t last = static_cast<uint32_t>(expected.size()) - 1;
        AcqModel model = model_for(plan, whole_symbols(obs, expected));
        ok = ok && no_errors(obs, why) && check_partial_symbols(obs, expected, last, why) &&
             check_acq(obs, model, true, why);
        summary += " " + std::to_string(plan.code) + " (" + std::to_string(expected.size()) + ", " +
                   std::to_string(obs.beats.count(last) ? obs.beats[last] : 0) + " beats of the last)";
      }
      if (!ok) {
        why = "window " + std::to_string(w) + " code " + std::to_string(plan.code) + ": " + why;
        break;
      }
    }
    tally.record("back-to-back windows at the full word rate, codes (symbols)" + summary + (ok ? "" : ": " + why),
                 ok);
  }

  // Reset in the middle of a transform or of its readout, with a new window from the first cycle after reset
  for (int trial = 0; trial < 6; trial++) {
    const bool readout = trial % 2 == 1;
    Channel ch;
    ch.code = rand_int(0, 17);
    ch.delay = rand_int(0, kSymbolSamples - 1);
    ch.amplitude = 3.0;
    ch.sigma = 6.0;
    Plan plan;
    plan.code = ch.code;
    plan.acq_symbols = rand_int(1, 3);
    plan.verify_symbols = 2;
    plan.threshold = 24;
    plan.samples = make_window(bench.rng(), ch, 8 * kSymbolSamples);
    const int symbol = rand_int(1, 4);
    const int64_t complete_word = (static_cast<int64_t>(symbol + 1) * kSymbolSamples + kLanes - 1) / kLanes - 1;
    const int offset = readout ? rand_int(103, 163) : rand_int(2, 98);
    plan.stop = Stop::kReset;
    plan.stop_word = complete_word + offset;
    plan.tail = 0;
    Observed obs = bench.run(plan);
    auto expected = expected_symbols(plan.samples, plan.code, obs.words);
    AcqModel model = model_for(plan, whole_symbols(obs, expected));
    std::string why;
    bool ok = no_errors(obs, why) && check_partial_symbols(obs, expected, static_cast<uint32_t>(symbol), why) &&
              check_acq(obs, model, true, why);
    const int cut_beats = obs.beats.count(symbol) ? obs.beats[symbol] : 0;
    if (ok && obs.late_outputs != 0) {
      ok = false;
      why = std::to_string(obs.late_outputs) + " outputs during reset";
    }
    if (ok && !readout && cut_beats != 0) {
      ok = false;
      why = std::to_string(cut_beats) + " beats of the symbol whose transform was reset";
    }
    Plan next;
    ch.code = rand_int(0, 17);
    ch.delay = rand_int(0, kSymbolSamples - 1);
    next.code = ch.code;
    next.acq_symbols = rand_int(2, 4);
    next.verify_symbols = 2;
    next.threshold = 24;
    next.samples = make_window(bench.rng(), ch, (next.acq_symbols + next.verify_symbols + 3) * kSymbolSamples);
    Observed again = bench.run(next);
    auto expected_next = expected_symbols(next.samples, next.code, again.words);
    ok = ok && check_window(next, again, expected_next, why);
    if (ok && !locked_near(again, ch.delay)) {
      ok = false;
      why = "no lock near delay " + std::to_string(ch.delay) + " in the window after reset";
    }
    char name[240];
    snprintf(name, sizeof name,
             "reset %d cycles after the last word of symbol %d, in its %s (%d beats out), restart in the first "
             "cycle after reset, code %d window: %zu symbols exact, %s",
             2 * offset, symbol, readout ? "readout" : "transform", cut_beats, next.code, expected_next.size(),
             again.locks.empty() ? "no lock" : describe(again.locks[0]).c_str());
    tally.record(std::string(name) + (ok ? "" : ": " + why), ok);
  }

  int assertion_failures = context->errorCount();
  tally.record("no assertion failed (" + std::to_string(assertion_failures) + ")", assertion_failures == 0);
  tally.record("watchdog did not expire after " + std::to_string(bench.cycles()) + " cycles", !bench.watchdog_expired());
  al_coverage_dump(context.get(), "rx_search");
  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
