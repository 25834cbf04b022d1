// Demodulator datapath testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_rx_demod_tb.h"
#include "al_model.h"
#include "channel.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

constexpr int kLanes = 5;
constexpr int kAdcW = 6;
constexpr int kRakeTaps = 32;
constexpr int kSoftW = 4;
constexpr int kPhrPairs = 78;
constexpr int kPhrChips = 512;
constexpr int kPreambleSymbolSamples = 1016;
constexpr int kPreambleLen = 16;
constexpr int kPulsePeakUnits = 240;
constexpr int kSampleUnits = 32;
constexpr int kChipUnits = 64;
constexpr int kCfoW = 12;
constexpr int kResetCycles = 6;
constexpr int kCirLoadCycle = 10;
constexpr int kCandidateLead = 250;
constexpr int kEndWordSlack = 1;
constexpr int kPhrEndLatency = 4;
constexpr int kDrainCycles = 400;
constexpr double kCirScale = 64.0;
constexpr double kGridLimit = 1.5;
constexpr double kTimingLimit = 0.6;
constexpr int kTauW = 28;
constexpr int kTauFrac = 24;
constexpr int kDriftW = 24;
constexpr int kDriftFrac = 20;
constexpr int kTimingW = 16;
constexpr int kTimingFrac = 12;
constexpr double kTwoPi = 6.283185307179586;
constexpr int kPulseSpanSamples = 16;

// One frame through the channel, with the sync values the bench derives from its truth
struct Case {
  std::string name;
  int psdu_len = 20;
  int sym_len = al::kSym128;
  int burst_mode = al::kPrf62;
  int code_index = 3;
  int shape = 0;
  uint16_t scr_seed = 0x2B4D;
  double tau = 0.0;
  double carrier_ppm = 0.0;
  double carrier_phase = 0.0;
  double clock_ppm = 0.0;
  std::vector<al_channel::Path> paths{al_channel::Path{}};
  bool noise = false;
  double ebn0_db = 10.0;
  uint64_t seed = 1;
  int fp_tap = 8;
  double cir_offset = 0.0;
  int sfd_delay = 300;
  int candidates = 3;
  bool drift_known = true;
  bool timing_known = true;  // the SFD hands over the path's offset from the estimate's peak
  double drift_given = 0.0;
  bool drift_forced = false;
  double grid_limit = kGridLimit;
  bool pull_in = false;
  int abort_after_pairs = -1;

  // Second weight set, loaded during the SFD search (after the first candidate) or after the SFD
  // event (into PHR symbol 0), its largest part scaled to a multiple of a power of two
  enum class Reload { kNone, kSearch, kData } reload = Reload::kNone;
  double first_peak = 0.0;   // largest part of the first set over a power of two, 0 for as built
  double reload_peak = 1.5;  // the same for the second set
  int reload_lead = 600;     // samples into PHR symbol 0 for a load after the SFD
  bool soft_range = true;    // a clean frame's soft magnitudes stay within 3 to 5 across the load
  bool expect_clean = true;
  bool expect_psdu = true;
  double loss_db = 1.0;
};

// What one run observed
struct Result {
  bool pass = true;
  int pairs = 0;
  int bit_errors = 0;
  int payload_bits = 0;
  int payload_errors = 0;
  int payload_erasures = 0;
  double expected_rate = 0.0;
  double ideal_rate = 0.0;
  double grid_error_max = 0.0;
  double timing_error_max = 0.0;
  double timing_error_rms = 0.0;
  int slips = 0;
  int min_soft = 99;
  int max_soft = 0;
  int64_t cycles = 0;
};

int g_failures = 0;
int g_passes = 0;

void check(bool condition, const std::string& what) {
  if (condition) {
    g_passes++;
  } else {
    g_failures++;
    std::printf("  FAIL: %s\n", what.c_str());
  }
}

int sign_extend(uint32_t value, int width) {
  uint32_t mask = (1u << width) - 1;
  value &= mask;
  return (value & (1u << (width - 1))) ? static_cast<int>(value) - (1 << width) : static_cast<int>(value);
}

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

// Sign error rates of the two soft values of an ideal coherent receiver, by simulation of its statistics
void ideal_rates(double esn0, uint64_t seed, double& g0_rate, double& g1_rate) {
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  double amplitude = std::sqrt(2.0 * esn0);
  int trials = 400000;
  int g0_errors = 0;
  for (int n = 0; n < trials; n++) {
    double signal = amplitude + normal(rng);
    double other = normal(rng);
    if (std::fabs(other) >= std::fabs(signal)) g0_errors++;
  }
  g0_rate = static_cast<double>(g0_errors) / trials;
  g1_rate = q_function(std::sqrt(esn0));
}

// Sign error rate of the payload's soft values from a coherent matched filter on the unquantised samples,
// built from the chips sent, the pulse definition and the true carrier
double oracle_rate(const Case& c, const al_channel::Channel& channel,
                   const std::vector<std::array<uint8_t, 2>>& coded, int payload_chips) {
  const al_channel::Truth& truth = channel.truth();
  int nb = c.burst_mode == al::kPrf62 ? payload_chips / 8 : payload_chips / 4;
  double eps = c.clock_ppm * 1e-6;
  double rate = c.carrier_ppm * 1e-6 * al_channel::kCarrierCyclesPerUnit;
  int errors = 0;
  int values = 0;
  for (size_t j = kPhrPairs; j < coded.size(); j++) {
    size_t symbol_first = truth.payload_first_chip + (j - kPhrPairs) * static_cast<size_t>(payload_chips);
    size_t burst_first = symbol_first + coded[j][0] * payload_chips / 2;
    int hop = (c.burst_mode == al::kPrf62 && truth.chips[burst_first] == 0) ? 1 : 0;
    std::vector<int> weights(nb);
    for (int n = 0; n < nb; n++) weights[n] = truth.chips[burst_first + hop * nb + n] * (coded[j][1] ? -1 : 1);

    // Correlate each half's candidate burst with the samples
    double real[2];
    for (int half = 0; half < 2; half++) {
      size_t first = symbol_first + half * payload_chips / 2 + hop * nb;
      double tap0 = static_cast<double>(truth.t_first) + kChipUnits * static_cast<double>(first) + c.tau;
      int64_t k0 = static_cast<int64_t>(std::floor(channel.to_rx(tap0) / kSampleUnits));
      al_channel::Complex sum{0.0, 0.0};
      for (int64_t k = k0; k < k0 + 2 * nb + kPulseSpanSamples; k++) {
        double when = kSampleUnits * static_cast<double>(k) * (1.0 + eps);
        al_channel::Complex expected{0.0, 0.0};
        for (int n = 0; n < nb; n++) {
          for (const auto& p : c.paths) {
            double since = when - (tap0 + kChipUnits * n + p.delay);
            expected += static_cast<double>(weights[n]) * p.gain * al_channel::pulse(c.shape, since / 16.0);
          }
        }
        double angle = kTwoPi * rate * (when - static_cast<double>(truth.t_first)) + c.carrier_phase;
        expected *= al_channel::Complex(std::cos(angle), std::sin(angle));
        sum += std::conj(expected) * channel.sample(k);
      }
      real[half] = sum.real();
    }
    double g0 = std::fabs(real[1]) - std::fabs(real[0]);
    double g1 = -(real[0] + real[1]);
    errors += ((g0 > 0) != (coded[j][0] == 1)) + ((g1 > 0) != (coded[j][1] == 1));
    values += 2;
  }
  return values ? static_cast<double>(errors) / values : 0.0;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Val_rx_demod_tb{context}) {}

  ~Bench() {
    top_->final();
    al_coverage_dump(context_, "rx_demod");
  }

  Result run(const Case& c);
  void set_trace(bool on) { trace_ = on; }

 private:
  void step();
  void idle_inputs();
  void reset();

  VerilatedContext* context_;
  std::unique_ptr<Val_rx_demod_tb> top_;
  int64_t cycle_ = 0;
  bool trace_ = false;
  bool started_ = false;
};

void Bench::idle_inputs() {
  top_->i_abort = 0;
  top_->i_word_valid = 0;
  top_->i_cir_valid = 0;
  top_->i_cand_valid = 0;
  top_->i_sfd_valid = 0;
  top_->i_decode_start = 0;
}

void Bench::step() {
  top_->i_clk = 0;
  top_->eval();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
}

void Bench::reset() {
  idle_inputs();
  top_->i_rst_n = 0;
  for (int n = 0; n < kResetCycles; n++) step();
  top_->i_rst_n = 1;
}

Result Bench::run(const Case& c) {
  Result result;
  char noise[32] = "";
  if (c.noise) std::snprintf(noise, sizeof(noise), ", Eb/N0 %.1f dB", c.ebn0_db);
  std::printf("case %s: P=%d L=%d %s, tau %.2f, carrier %+.0f ppm, clock %+.0f ppm%s\n", c.name.c_str(),
              c.psdu_len, c.sym_len == al::kSym512 ? 512 : 128, c.burst_mode == al::kPrf62 ? "62.4 MHz" : "124.8 MHz",
              c.tau, c.carrier_ppm, c.clock_ppm, noise);
  std::fflush(stdout);

  // Anchor's frame
  std::mt19937_64 rng(c.seed * 7919 + 17);
  al_channel::Config config;
  config.desc.timing = al::kAtTime;
  config.desc.psdu_len = c.psdu_len;
  config.desc.sym_len = c.sym_len;
  config.desc.burst_mode = c.burst_mode;
  config.desc.preamble_len = kPreambleLen;
  config.desc.code_index = c.code_index;
  config.desc.sfd = 0x5A;
  config.desc.shape = c.shape;
  config.desc.scr_seed = c.scr_seed;
  config.desc.sched_time = (uint64_t{1} << 20) + uint64_t{kPreambleLen + 8} * al::kPreambleSymbolUnits;
  config.seq = static_cast<uint8_t>(rng());
  config.txbuf.resize(1024);
  for (auto& byte : config.txbuf) byte = static_cast<uint8_t>(rng());
  config.tau = c.tau;
  config.paths = c.paths;
  config.carrier_ppm = c.carrier_ppm;
  config.carrier_phase = c.carrier_phase;
  config.clock_ppm = c.clock_ppm;
  config.noise = c.noise;
  config.ebn0_db = c.ebn0_db;
  config.seed = c.seed;
  al_channel::Channel channel(config);
  const al_channel::Truth& truth = channel.truth();

  // Coded bits as sent
  std::vector<std::array<uint8_t, 2>> phr_coded = al::conv_encode(al::phr_symbols(config.desc));
  std::vector<std::array<uint8_t, 2>> payload_coded;
  if (c.psdu_len > 0) payload_coded = al::conv_encode(al::payload_symbols(truth.psdu));
  std::vector<std::array<uint8_t, 2>> coded = phr_coded;
  coded.insert(coded.end(), payload_coded.begin(), payload_coded.end());
  check(static_cast<int>(phr_coded.size()) == kPhrPairs, "the model's PHR has 78 encoder bits");

  // Data symbol grid from the truth: first-path peak of each symbol's first chip, in samples
  double eps = c.clock_ppm * 1e-6;
  double earliest = c.paths[0].delay;
  for (const auto& p : c.paths) earliest = std::min(earliest, p.delay);
  int payload_chips = (c.sym_len == al::kSym512) ? 512 : 128;
  auto symbol_peak = [&](int j) {
    int64_t chips = int64_t{kPhrChips} * std::min(j, kPhrPairs) + int64_t{payload_chips} * std::max(0, j - kPhrPairs);
    double tap0 = static_cast<double>(truth.t_r) + kChipUnits * static_cast<double>(chips) + c.tau + earliest;
    return (channel.to_rx(tap0 + kPulsePeakUnits) - static_cast<double>(config.adc_start)) / kSampleUnits;
  };
  double peak0 = symbol_peak(0);
  int64_t s0 = static_cast<int64_t>(std::llround(peak0)) - c.fp_tap;
  // Tap of the estimate's peak: the loop's timing offset must bring it onto each symbol's path
  double template_peak = peak0 - static_cast<double>(s0) - c.cir_offset;

  // Channel estimate at the grid, from the pulse definition, with its own timing error
  std::vector<int> cir_re(kRakeTaps);
  std::vector<int> cir_im(kRakeTaps);
  for (int t = 0; t < kRakeTaps; t++) {
    double k = static_cast<double>(s0 + t) + c.cir_offset;
    double when = static_cast<double>(config.adc_start) + kSampleUnits * k * (1.0 + eps);
    al_channel::Complex h{0.0, 0.0};
    for (const auto& p : c.paths) {
      double since = when - (static_cast<double>(truth.t_r) + c.tau + p.delay);
      h += p.gain * al_channel::pulse(c.shape, since / 16.0);
    }
    h *= truth.gain * kCirScale;
    cir_re[t] = static_cast<int>(std::lround(h.real()));
    cir_im[t] = static_cast<int>(std::lround(h.imag()));
  }

  // Scale a set so its largest part is the given multiple of a power of two. The rake keeps only
  // the leading bits, so sets that differ in that multiple give outputs of different amplitude.
  auto scaled_set = [&](double peak, std::vector<int>& re, std::vector<int>& im) {
    re = cir_re;
    im = cir_im;
    if (peak <= 0.0) return;
    int largest = 1;
    for (int t = 0; t < kRakeTaps; t++) largest = std::max({largest, std::abs(cir_re[t]), std::abs(cir_im[t])});
    double factor = peak * 4096.0 / largest;
    for (int t = 0; t < kRakeTaps; t++) {
      re[t] = static_cast<int>(std::lround(cir_re[t] * factor));
      im[t] = static_cast<int>(std::lround(cir_im[t] * factor));
    }
  };
  std::vector<int> first_re, first_im, second_re, second_im;
  scaled_set(c.first_peak, first_re, first_im);
  scaled_set(c.reload_peak, second_re, second_im);

  // Carrier phase at the grid start and its step per preamble symbol
  double rate = c.carrier_ppm * 1e-6 * al_channel::kCarrierCyclesPerUnit;
  double when0 = static_cast<double>(config.adc_start) + kSampleUnits * static_cast<double>(s0 + c.fp_tap) * (1.0 + eps);
  double turns0 = rate * (when0 - static_cast<double>(truth.t_first)) + c.carrier_phase / kTwoPi;
  turns0 -= std::floor(turns0);
  uint32_t phase_in = static_cast<uint32_t>(std::llround(turns0 * 65536.0)) & 0xFFFF;
  double step_turns = rate * kSampleUnits * (1.0 + eps) * kPreambleSymbolSamples;
  int cfo = static_cast<int>(std::lround(step_turns * 4096.0));
  check(cfo >= -2048 && cfo <= 2047, c.name + ": CFO step fits its field");

  // Path drift on the sample grid per preamble symbol, as the SFD unit's tracking would give it
  double drift_samples = c.drift_known ? -kPreambleSymbolSamples * eps / (1.0 + eps) : 0.0;
  if (c.drift_forced) drift_samples = c.drift_given;
  int drift = static_cast<int>(std::lround(drift_samples * (1 << kDriftFrac)));

  // Timing offset of PHR symbol 0's path from the estimate's peak, as the SFD unit's loop leaves it
  int timing = c.timing_known ? static_cast<int>(std::lround(c.cir_offset * (1 << kTimingFrac))) : 0;

  // Expected end of the last symbol: one chip after the last chip's tap 0, less the half sample the grid rounds off
  double end_expected = (truth.last_chip_rx + kChipUnits - kSampleUnits / 2 - static_cast<double>(config.adc_start)) /
                        kSampleUnits;
  double phr_end_expected = symbol_peak(kPhrPairs) - 8.0;
  if (c.psdu_len == 0) end_expected = phr_end_expected;

  // The PHR's last chip, and the end of the last pulse of its last burst on the latest path
  double latest = c.paths[0].delay;
  for (const auto& p : c.paths) latest = std::max(latest, p.delay);
  size_t phr_last_chip = truth.rmarker_chip + size_t{kPhrPairs} * kPhrChips - 1;
  size_t burst_last_chip = phr_last_chip;
  while (truth.chips[burst_last_chip] == 0) burst_last_chip--;
  auto chip_sample = [&](size_t chip, double after) {
    double tap0 = static_cast<double>(truth.t_first) + kChipUnits * static_cast<double>(chip) + c.tau + after;
    return (channel.to_rx(tap0) - static_cast<double>(config.adc_start)) / kSampleUnits;
  };
  double phr_last_chip_sample = chip_sample(phr_last_chip, earliest);
  double burst_end_sample = chip_sample(burst_last_chip, latest + al_channel::kPulseEndUnits);

  // Window from a few preamble symbols before the data grid
  int64_t first_word = (s0 - int64_t{c.candidates + 1} * kPreambleSymbolSamples) / kLanes - 10;
  int64_t last_word = channel.last_signal_word() + 400;
  int64_t watchdog = 2 * (last_word - first_word) + 20000;

  // Reset before the first frame, and abort the last one's units before every other
  if (!started_) {
    reset();
    started_ = true;
  } else {
    idle_inputs();
    top_->i_abort = 1;
    step();
    idle_inputs();
    top_->eval();
    check(!top_->o_demod_busy && !top_->o_burst_valid_obs && top_->o_decode_idle,
          c.name + ": demodulator, bank and decoders idle the cycle after an abort");
  }
  top_->i_scr_seed = c.scr_seed;
  top_->i_sym_short = (c.sym_len == al::kSym128);
  top_->i_burst_fast = (c.burst_mode == al::kPrf124);

  // Candidate starts, the last being the data grid
  std::vector<int64_t> cand_starts;
  for (int k = c.candidates; k >= 0; k--) cand_starts.push_back(s0 - int64_t{k} * kPreambleSymbolSamples);
  size_t next_cand = 0;

  int64_t word = first_word;
  int64_t prev_word_index = -1;
  int64_t last_word_index = -1;
  bool word_now = false;
  int cir_beat = 0;
  int reload_beat = 0;
  int64_t reload_word = -1;
  bool sfd_given = false;
  bool phr_seen = false;
  bool phr_ok = false;
  int phr_bits = -1;
  int phr_len = -1;
  int phr_corrections = -1;
  int64_t phr_cycle = -1;
  bool done_seen = false;
  bool done_crc = false;
  int done_bytes = -1;
  bool air_end_seen = false;
  int64_t air_end_word = -1;
  bool phr_end_seen = false;
  int64_t phr_end_word = -1;
  int64_t air_end_cycle = -1;
  int pairs_after_phr = 0;
  int extra_events = 0;
  std::vector<int> pair_g0;
  std::vector<int> pair_g1;
  std::vector<int> pair_last;
  std::vector<double> pair_tau;
  std::vector<int64_t> pair_sample;
  std::vector<uint32_t> buffer(256, 0);
  std::vector<bool> written(256, false);
  int writes = 0;
  bool first_beat = true;
  std::vector<int64_t> grid;
  int64_t start_cycle = cycle_;
  int64_t end_cycle = -1;
  bool timed_out = false;

  while (true) {
    idle_inputs();
    int64_t local = cycle_ - start_cycle;

    // One ADC word every second cycle
    word_now = false;
    if ((local & 1) == 0 && word <= last_word) {
      word_now = true;
      al_channel::Word w = channel.word(word);
      uint32_t re = 0;
      uint32_t im = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        re |= (static_cast<uint32_t>(w.i[lane]) & 0x3F) << (kAdcW * lane);
        im |= (static_cast<uint32_t>(w.q[lane]) & 0x3F) << (kAdcW * lane);
      }
      top_->i_word_valid = 1;
      top_->i_word_index = static_cast<uint32_t>(word * kLanes);
      top_->i_word_re = re;
      top_->i_word_im = im;
      prev_word_index = last_word_index;
      last_word_index = word * kLanes;
      word++;
    }

    // Channel estimate, then the SFD search's candidates, then the SFD
    if (local >= kCirLoadCycle && cir_beat < kRakeTaps) {
      int tap = (cir_beat * 13) % kRakeTaps;
      top_->i_cir_valid = 1;
      top_->i_cir_tap = tap;
      top_->i_cir_re = static_cast<uint32_t>(first_re[tap]) & 0xFFFF;
      top_->i_cir_im = static_cast<uint32_t>(first_im[tap]) & 0xFFFF;
      cir_beat++;
    } else if (cir_beat == kRakeTaps && next_cand < cand_starts.size() &&
               last_word_index >= cand_starts[next_cand] - kPreambleSymbolSamples + kCandidateLead) {
      top_->i_cand_valid = 1;
      top_->i_cand_start = static_cast<uint32_t>(cand_starts[next_cand]);
      next_cand++;
    } else if (next_cand == cand_starts.size() && !sfd_given && last_word_index >= s0 + c.sfd_delay) {
      top_->i_sfd_valid = 1;
      top_->i_sfd_start = static_cast<uint32_t>(s0);
      top_->i_sfd_phase = phase_in;
      top_->i_sfd_cfo = static_cast<uint32_t>(cfo) & ((1u << kCfoW) - 1);
      top_->i_sfd_fp_tap = c.fp_tap;
      top_->i_sfd_drift = static_cast<uint32_t>(drift) & ((1u << kDriftW) - 1);
      top_->i_sfd_timing = static_cast<uint32_t>(timing) & ((1u << kTimingW) - 1);
      top_->i_decode_start = 1;
      sfd_given = true;
    }

    // Load the second set once its point is passed, one tap a beat in the bench's own order
    bool reload_due = (c.reload == Case::Reload::kSearch && next_cand >= 2) ||
                      (c.reload == Case::Reload::kData && sfd_given && last_word_index >= s0 + c.reload_lead);
    if (reload_due && reload_beat < kRakeTaps && !top_->i_cir_valid) {
      int tap = (reload_beat * 7 + 3) % kRakeTaps;
      top_->i_cir_valid = 1;
      top_->i_cir_tap = tap;
      top_->i_cir_re = static_cast<uint32_t>(second_re[tap]) & 0xFFFF;
      top_->i_cir_im = static_cast<uint32_t>(second_im[tap]) & 0xFFFF;
      if (reload_beat == 0) reload_word = last_word_index;
      reload_beat++;
    }

    // Sample the outputs of this cycle
    top_->eval();
    if (top_->o_burst_valid_obs && top_->o_burst_ready_obs) {
      if (first_beat) grid.push_back(static_cast<int64_t>(top_->o_burst_start_obs));
      first_beat = top_->o_burst_last_obs;
    }
    if (top_->o_pair_valid) {
      pair_g0.push_back(sign_extend(top_->o_pair_g0, kSoftW));
      pair_g1.push_back(sign_extend(top_->o_pair_g1, kSoftW));
      pair_last.push_back(top_->o_pair_last);
      pair_tau.push_back(static_cast<double>(sign_extend(top_->o_tau_obs, kTauW)) / (1 << kTauFrac));
      pair_sample.push_back((word_now ? prev_word_index : last_word_index) + kLanes - 1);
      if (phr_seen) pairs_after_phr++;
    }
    if (top_->o_phr_valid) {
      if (phr_seen) extra_events++;
      phr_seen = true;
      phr_ok = top_->o_phr_ok;
      phr_bits = top_->o_phr_payload_bits;
      phr_len = top_->o_phr_psdu_len;
      phr_corrections = top_->o_phr_corrections;
      phr_cycle = cycle_;
    }
    if (top_->o_done_valid) {
      if (done_seen) extra_events++;
      done_seen = true;
      done_crc = top_->o_done_crc_ok;
      done_bytes = top_->o_done_bytes;
    }
    if (top_->o_phr_end) {
      if (phr_end_seen || air_end_seen) extra_events++;
      phr_end_seen = true;
      phr_end_word = word_now ? prev_word_index : last_word_index;
    }
    if (top_->o_air_end) {
      if (air_end_seen) extra_events++;
      air_end_seen = true;
      air_end_word = word_now ? prev_word_index : last_word_index;
      air_end_cycle = cycle_;
    }
    if (top_->o_wr_en) {
      int addr = top_->o_wr_addr;
      if (written[addr]) extra_events++;
      buffer[addr] = top_->o_wr_data;
      written[addr] = true;
      writes++;
    }
    if (top_->o_demod_error || top_->o_bank_error) {
      check(false, c.name + ": no unit error flag (demod " + std::to_string(top_->o_demod_error) + ", bank " +
                       std::to_string(top_->o_bank_error) + ")");
      break;
    }
    step();
    if (context_->gotError()) {
      check(false, c.name + ": no assertion fails");
      break;
    }

    // Abort in mid-frame, then nothing more may come out
    if (c.abort_after_pairs >= 0 && static_cast<int>(pair_g0.size()) >= c.abort_after_pairs) {
      idle_inputs();
      top_->i_abort = 1;
      step();
      int leaks = 0;
      for (int n = 0; n < kDrainCycles; n++) {
        idle_inputs();
        if ((n & 1) == 0 && word <= last_word) {
          top_->i_word_valid = 1;
          top_->i_word_index = static_cast<uint32_t>(word * kLanes);
          word++;
        }
        top_->eval();
        if (n == 0) check(!top_->o_demod_busy, c.name + ": demodulator idle the cycle after the abort");
        leaks += top_->o_pair_valid + top_->o_burst_valid_obs + top_->o_phr_end + top_->o_air_end + top_->o_phr_valid +
                 top_->o_done_valid + top_->o_wr_en;
        step();
      }
      check(leaks == 0, c.name + ": no pair, descriptor, event or write after the abort");
      std::printf("  aborted after %zu pairs, %d outputs after the abort\n", pair_g0.size(), leaks);
      result.cycles = cycle_ - start_cycle;
      return result;
    }

    // End once the frame is decoded and the end event is out
    bool finished = air_end_seen && phr_seen && (c.psdu_len == 0 || !phr_ok || done_seen);
    if (finished && end_cycle < 0) end_cycle = cycle_;
    if (end_cycle >= 0 && cycle_ - end_cycle >= kDrainCycles) break;
    if (phr_seen && !phr_ok && cycle_ - phr_cycle >= kDrainCycles) break;
    if (cycle_ - start_cycle > watchdog) {
      timed_out = true;
      break;
    }
  }
  result.cycles = cycle_ - start_cycle;
  check(!timed_out, c.name + ": frame finished before the watchdog");

  // PHR event and the frame's pairs
  check(phr_seen && phr_ok, c.name + ": PHR accepted");
  check(phr_len == c.psdu_len, c.name + ": PHR length " + std::to_string(phr_len));
  check(phr_bits == static_cast<int>(payload_coded.size()),
        c.name + ": payload encoder bits " + std::to_string(phr_bits) + ", sent " + std::to_string(payload_coded.size()));
  size_t expect_pairs = coded.size();
  if (c.psdu_len == 0) {
    check(pair_g0.size() >= expect_pairs, c.name + ": every PHR pair given");
    check(pairs_after_phr == 0, c.name + ": no pair after the PHR of a PHR-only frame");
  } else {
    check(pair_g0.size() == expect_pairs, c.name + ": pair count " + std::to_string(pair_g0.size()) + ", expected " +
                                              std::to_string(expect_pairs));
  }
  check(extra_events == 0, c.name + ": every event and buffer word once");

  // Hard decisions against the coded bits, a zero soft value being an erasure
  size_t compared = std::min(pair_g0.size(), expect_pairs);
  for (size_t n = 0; n < compared; n++) {
    int values[2] = {pair_g0[n], pair_g1[n]};
    for (int k = 0; k < 2; k++) {
      bool erased = values[k] == 0;
      bool wrong = !erased && ((values[k] > 0) != (coded[n][k] == 1));
      result.bit_errors += wrong || erased;
      if (n >= static_cast<size_t>(kPhrPairs)) {
        result.payload_bits++;
        result.payload_errors += wrong;
        result.payload_erasures += erased;
      }
      result.min_soft = std::min(result.min_soft, std::abs(values[k]));
      result.max_soft = std::max(result.max_soft, std::abs(values[k]));
    }
  }
  result.pairs = static_cast<int>(pair_g0.size());
  if (compared > 0) {
    check(pair_last.size() > static_cast<size_t>(kPhrPairs - 1) && pair_last[kPhrPairs - 1] == 1,
          c.name + ": PHR's last pair marked");
    if (c.psdu_len > 0) check(pair_last.back() == 1, c.name + ": frame's last pair marked");
  }
  if (c.expect_clean) {
    check(phr_corrections == 0, c.name + ": PHR decoded without RS corrections");
    check(result.bit_errors == 0, c.name + ": every hard decision equals the coded bit (" +
                                      std::to_string(result.bit_errors) + " errors)");
  }

  // Sign error rate against an ideal receiver at the frame's Es/N0 less the allowed loss, an erasure counting half
  if (c.noise && result.payload_bits > 0) {
    double es = truth.eb * 8.0 * c.psdu_len / static_cast<double>(payload_coded.size());
    double esn0 = es / truth.n0;
    double g0_rate = 0.0;
    double g1_rate = 0.0;
    ideal_rates(esn0, c.seed, g0_rate, g1_rate);
    result.ideal_rate = 0.5 * (g0_rate + g1_rate);
    ideal_rates(esn0 * std::pow(10.0, -c.loss_db / 10.0), c.seed + 1, g0_rate, g1_rate);
    result.expected_rate = 0.5 * (g0_rate + g1_rate);
    double oracle = oracle_rate(c, channel, coded, payload_chips);
    double measured = (result.payload_errors + 0.5 * result.payload_erasures) / result.payload_bits;
    double bound = result.expected_rate + 3.0 * std::sqrt(result.expected_rate / result.payload_bits);
    std::printf("  Es/N0 %.2f dB: %d sign errors and %d erasures in %d payload values, rate %.4f\n",
                10.0 * std::log10(esn0), result.payload_errors, result.payload_erasures, result.payload_bits, measured);
    std::printf("  ideal receiver %.4f, matched filter on the unquantised samples %.4f, bound %.4f at %.1f dB loss\n",
                result.ideal_rate, oracle, bound, c.loss_db);
    check(measured <= bound, c.name + ": sign error rate within the bound");
  }

  // PSDU through the decoders
  if (c.psdu_len > 0 && c.expect_psdu) {
    check(done_seen && done_crc, c.name + ": payload decoded with a good FCS");
    check(done_bytes == c.psdu_len, c.name + ": byte count " + std::to_string(done_bytes));
    bool same = true;
    for (int k = 0; k < c.psdu_len; k++) {
      uint8_t got = static_cast<uint8_t>(buffer[k / 4] >> (8 * (k % 4)));
      if (got != truth.psdu[k]) same = false;
    }
    check(same, c.name + ": PSDU in the buffer equals the PSDU sent");
    check(writes == (c.psdu_len + 3) / 4, c.name + ": one write per buffer word");
  }

  // The window takes the PHR's last chip after the last burst and at most 4 cycles after the ADC
  // word that holds the chip. The front passes a sample on 3 or 5 cycles after its ADC word,
  // depending on the window's lane alignment, so the event must come with a word before the one
  // that holds the chip's tap 0, and with or after the word that takes the burst's last sample.
  check(phr_end_seen, c.name + ": end of the PHR's last symbol told");
  if (phr_end_seen) {
    double after_burst = static_cast<double>(phr_end_word + kLanes) - burst_end_sample;
    double before_chip = std::floor(phr_last_chip_sample) - static_cast<double>(phr_end_word + kLanes);
    std::printf("  PHR end event with word %lld, %.2f samples after the last burst, %.0f samples before the word "
                "of the PHR's last chip at sample %.2f\n",
                static_cast<long long>(phr_end_word), after_burst, before_chip, phr_last_chip_sample);
    check(after_burst >= 0.0, c.name + ": PHR end event after the PHR's last burst");
    check(before_chip >= 0.0, c.name + ": PHR end event with a word before the one of the PHR's last chip");
  }

  // Frame end told at the end of the last symbol
  check(air_end_seen, c.name + ": end of the frame's last symbol told");
  if (air_end_seen) {
    if (c.psdu_len > 0) {
      bool in_word = end_expected >= static_cast<double>(air_end_word) - kEndWordSlack &&
                     end_expected <= static_cast<double>(air_end_word + kLanes - 1 + kEndWordSlack);
      std::printf("  end event with word %lld, last symbol's end expected at sample %.2f\n",
                  static_cast<long long>(air_end_word), end_expected);
      check(in_word, c.name + ": end event with the word that holds the last symbol's end");
    } else {
      std::printf("  end event with word %lld, %lld cycles after the PHR event, PHR's end expected at sample %.2f\n",
                  static_cast<long long>(air_end_word), static_cast<long long>(air_end_cycle - phr_cycle),
                  end_expected);
      bool in_word = end_expected >= static_cast<double>(air_end_word) - kEndWordSlack &&
                     end_expected <= static_cast<double>(air_end_word + kLanes - 1 + kEndWordSlack);
      bool after_phr = air_end_cycle - phr_cycle >= 0 && air_end_cycle - phr_cycle <= kPhrEndLatency &&
                       static_cast<double>(air_end_word + kLanes - 1 + kEndWordSlack) >= end_expected;
      check(in_word || after_phr, c.name + ": end event at the PHR's end, or right after a later PHR event");
    }
  }

  // Symbol grid and the loop's timing offset against the truth
  size_t frame_symbols = (c.psdu_len == 0) ? kPhrPairs : expect_pairs;
  size_t data_first = static_cast<size_t>(c.candidates);
  double timing_square = 0.0;
  int timing_count = 0;
  std::vector<double> needed(frame_symbols, 0.0);
  for (size_t j = 0; j + data_first < grid.size() && j < frame_symbols; j++) {
    double path_tap = symbol_peak(static_cast<int>(j)) - static_cast<double>(grid[j + data_first]);
    needed[j] = path_tap - template_peak;
    result.grid_error_max = std::max(result.grid_error_max, std::fabs(needed[j]));
    if (j > 0) {
      int64_t step = grid[j + data_first] - grid[j + data_first - 1];
      int64_t nominal = (j <= static_cast<size_t>(kPhrPairs)) ? 1024 : 2 * payload_chips;
      if (step != nominal) result.slips++;
    }
    if (j > 0 && j < pair_tau.size()) {
      double error = pair_tau[j] - needed[j];
      result.timing_error_max = std::max(result.timing_error_max, std::fabs(error));
      timing_square += error * error;
      timing_count++;
    }
  }
  result.timing_error_rms = timing_count ? std::sqrt(timing_square / timing_count) : 0.0;

  // PHR symbol 0 starts from the offset handed over, within its 2^-12 sample
  if (!pair_tau.empty() && !needed.empty()) {
    double handed = static_cast<double>(timing) / (1 << kTimingFrac);
    std::printf("  timing offset at PHR symbol 0: %+.4f samples, handed over %+.4f, path %+.4f\n", pair_tau[0],
                handed, needed[0]);
    check(std::fabs(pair_tau[0] - handed) <= 1.0 / (1 << kTimingFrac),
          c.name + ": timing loop starts from the offset handed over");
  }
  if (trace_) {
    for (size_t j = 0; j + data_first < grid.size() && j < frame_symbols; j++) {
      std::printf("    symbol %zu start %lld offset needed %+.3f loop %+.3f soft %d %d coded %d %d\n", j,
                  static_cast<long long>(grid[j + data_first]), needed[j], j < pair_tau.size() ? pair_tau[j] : 99.0,
                  j < pair_g0.size() ? pair_g0[j] : 99,
                  j < pair_g1.size() ? pair_g1[j] : 99, coded[j][0], coded[j][1]);
    }
  }
  check(grid.size() >= data_first + frame_symbols, c.name + ": a descriptor for every symbol");

  // Check that no pair leaves before the samples of its symbol's second half have come in
  int early_pairs = 0;
  int64_t least_margin = INT64_MAX;
  for (size_t j = 0; j < pair_sample.size() && j + data_first < grid.size(); j++) {
    int64_t half = (j < static_cast<size_t>(kPhrPairs)) ? kPhrChips : payload_chips;
    int64_t margin = pair_sample[j] - (grid[j + data_first] + half);
    least_margin = std::min(least_margin, margin);
    if (margin < 0) early_pairs++;
  }
  std::printf("  every pair at least %lld samples after its symbol's second half starts\n",
              static_cast<long long>(least_margin));
  check(early_pairs == 0, c.name + ": no pair before its symbol's second half arrives (" +
                              std::to_string(early_pairs) + " early)");
  std::printf("  %d pairs, %d hard errors, soft magnitudes %d to %d, %lld cycles\n", result.pairs, result.bit_errors,
              result.min_soft, result.max_soft, static_cast<long long>(result.cycles));

  // A symbol at the amplitude reference gives a soft magnitude of 4, and the reference is taken
  // on the weights each symbol is raked with, so a clean frame stays near 4 across a new set
  if (c.reload != Case::Reload::kNone) {
    std::printf("  second weight set loaded from word %lld, %d beats\n", static_cast<long long>(reload_word),
                reload_beat);
    check(reload_beat == kRakeTaps, c.name + ": second weight set loaded");
    if (c.expect_clean && c.soft_range) {
      check(result.min_soft >= 3 && result.max_soft <= 5,
            c.name + ": soft magnitudes of the clean frame within 3 to 5 across the new weights");
    }
  }
  std::printf("  grid within %.2f samples of the path with %d slips, timing offset within %.3f (rms %.3f) samples\n",
              result.grid_error_max, result.slips, result.timing_error_max, result.timing_error_rms);
  char grid_text[64];
  std::snprintf(grid_text, sizeof grid_text, ": symbol grid within %.1f samples of the path", c.grid_limit);
  check(result.grid_error_max <= c.grid_limit, c.name + grid_text);
  if (!c.noise && !c.pull_in) {
    check(result.timing_error_max <= kTimingLimit, c.name + ": timing offset within 0.6 samples of the path");
  }
  std::fflush(stdout);
  return result;
}

Case base_case(const std::string& name, int psdu, int sym_len, int burst, uint64_t seed) {
  Case c;
  c.name = name;
  c.psdu_len = psdu;
  c.sym_len = sym_len;
  c.burst_mode = burst;
  c.seed = seed;
  std::mt19937_64 rng(seed);
  c.tau = std::uniform_real_distribution<double>(0.0, 64.0)(rng);
  c.carrier_phase = std::uniform_real_distribution<double>(-3.14159, 3.14159)(rng);
  c.code_index = static_cast<int>(rng() % 18);
  c.scr_seed = static_cast<uint16_t>(1 + rng() % 0x7FFF);
  c.shape = static_cast<int>(rng() % 2);
  c.fp_tap = 4 + static_cast<int>(rng() % 7);
  c.sfd_delay = 150 + static_cast<int>(rng() % 700);
  return c;
}

std::vector<Case> ci_cases() {
  std::vector<Case> cases;

  // Clean frames in both burst modes and both payload lengths, offsets at 0 and at both limits
  Case c = base_case("clean-62-128", 20, al::kSym128, al::kPrf62, 101);
  cases.push_back(c);
  c = base_case("clean-124-128-plus40", 20, al::kSym128, al::kPrf124, 102);
  c.carrier_ppm = 40.0;
  c.clock_ppm = 40.0;
  cases.push_back(c);
  c = base_case("clean-62-512-minus40", 20, al::kSym512, al::kPrf62, 103);
  c.carrier_ppm = -40.0;
  c.clock_ppm = -40.0;
  cases.push_back(c);
  c = base_case("clean-124-512-offsets", 42, al::kSym512, al::kPrf124, 104);
  c.carrier_ppm = 40.0;
  c.clock_ppm = -40.0;
  c.cir_offset = 0.4;
  c.drift_known = false;
  c.timing_known = false;
  cases.push_back(c);

  // Every sample phase of the arrival, quarter units apart in the sixteenths
  for (int phase = 0; phase < 8; phase++) {
    c = base_case("phase-" + std::to_string(phase), 5, phase % 2 ? al::kSym512 : al::kSym128,
                  (phase / 2) % 2 ? al::kPrf124 : al::kPrf62, 200 + phase);
    c.tau = 1000.0 + 4.0 * phase + 0.0625 * (phase * 5 % 16);
    c.carrier_ppm = (phase % 3 - 1) * 40.0;
    c.clock_ppm = ((phase + 1) % 3 - 1) * 40.0;
    c.cir_offset = (phase % 4 - 1.5) * 0.25;
    c.drift_known = (phase % 2 == 0);
    c.timing_known = (phase % 4 < 2);
    cases.push_back(c);
  }

  // PHR-only beacons
  c = base_case("phr-only-62-128", 0, al::kSym128, al::kPrf62, 301);
  c.clock_ppm = 40.0;
  cases.push_back(c);
  c = base_case("phr-only-124-512", 0, al::kSym512, al::kPrf124, 302);
  c.carrier_ppm = -40.0;
  cases.push_back(c);

  // Two paths inside the rake window
  c = base_case("two-path", 30, al::kSym128, al::kPrf124, 401);
  c.paths = {al_channel::Path{0.0, {1.0, 0.0}}, al_channel::Path{200.0, {-0.3, 0.4}}};
  cases.push_back(c);

  // Abort in the payload; the next frame starts from the abort alone
  c = base_case("abort-payload", 60, al::kSym128, al::kPrf62, 451);
  c.clock_ppm = -40.0;
  c.abort_after_pairs = 120;
  cases.push_back(c);
  c = base_case("after-abort", 20, al::kSym128, al::kPrf62, 452);
  c.carrier_ppm = -40.0;
  cases.push_back(c);

  // Tracking over the longest payloads at the clock limits
  c = base_case("long-62-512-plus40", 1023, al::kSym512, al::kPrf62, 501);
  c.carrier_ppm = 40.0;
  c.clock_ppm = 40.0;
  cases.push_back(c);
  c = base_case("long-124-128-minus40", 1023, al::kSym128, al::kPrf124, 502);
  c.carrier_ppm = -40.0;
  c.clock_ppm = -40.0;
  cases.push_back(c);

  // AWGN: sign error rate against the ideal receiver at 6 dB, and the PSDU at 8 dB
  c = base_case("awgn-6dB-124-128", 200, al::kSym128, al::kPrf124, 601);
  c.noise = true;
  c.ebn0_db = 6.0;
  c.carrier_ppm = 40.0;
  c.clock_ppm = 40.0;
  c.expect_clean = false;
  c.expect_psdu = false;
  cases.push_back(c);
  c = base_case("awgn-6dB-62-512", 100, al::kSym512, al::kPrf62, 602);
  c.drift_known = false;
  c.noise = true;
  c.ebn0_db = 6.0;
  c.carrier_ppm = -40.0;
  c.clock_ppm = -40.0;
  c.expect_clean = false;
  c.expect_psdu = false;
  cases.push_back(c);
  for (int n = 0; n < 4; n++) {
    c = base_case("awgn-8dB-" + std::to_string(n), 20, n % 2 ? al::kSym512 : al::kSym128,
                  n / 2 ? al::kPrf124 : al::kPrf62, 700 + n);
    c.noise = true;
    c.ebn0_db = 8.0;
    c.carrier_ppm = n % 2 ? 40.0 : -40.0;
    c.clock_ppm = c.carrier_ppm;
    c.expect_clean = false;
    cases.push_back(c);
  }

  // Drift handed over at eight times the clock offset and of the wrong sign, as a noisy
  // preamble can give it. The loop must pull it in without the timing offset running away,
  // and the grid may lag by up to two samples while it does.
  for (int n = 0; n < 2; n++) {
    c = base_case("wrong-drift-" + std::to_string(n), 20, al::kSym512, al::kPrf124, 711 + n);
    c.carrier_ppm = n ? -40.0 : 40.0;
    c.clock_ppm = c.carrier_ppm;
    c.drift_forced = true;
    c.drift_given = n ? -0.44 : 0.33;
    c.grid_limit = 2.5;
    c.pull_in = true;
    cases.push_back(c);
  }

  // New weights in the SFD search and into PHR symbol 0, at about twice and half the
  // amplitude of the set before them
  c = base_case("weights-search", 20, al::kSym128, al::kPrf124, 821);
  c.carrier_ppm = 25.0;
  c.clock_ppm = 25.0;
  c.reload = Case::Reload::kSearch;
  c.first_peak = 1.05;
  c.reload_peak = 1.95;
  cases.push_back(c);
  c = base_case("weights-final-up", 20, al::kSym512, al::kPrf62, 822);
  c.carrier_ppm = -30.0;
  c.clock_ppm = -30.0;
  c.reload = Case::Reload::kData;
  c.first_peak = 1.05;
  c.reload_peak = 1.95;
  cases.push_back(c);
  c = base_case("weights-final-down", 0, al::kSym128, al::kPrf124, 823);
  c.carrier_ppm = 10.0;
  c.clock_ppm = -35.0;
  c.reload = Case::Reload::kData;
  c.reload_lead = 200;
  c.first_peak = 1.95;
  c.reload_peak = 1.05;
  cases.push_back(c);

  // A lone candidate claimed before its results, in two windows running, so the second one
  // gets the candidate number that the first one held when it was aborted
  for (int n = 0; n < 2; n++) {
    c = base_case("one-candidate-" + std::to_string(n), 20, al::kSym128, n ? al::kPrf124 : al::kPrf62, 801 + n);
    c.candidates = 0;
    c.sfd_delay = 160;
    cases.push_back(c);
  }
  return cases;
}

// Random cases over every mode and offset, for the sweep outside CI
std::vector<Case> sweep_cases(int count, uint64_t seed) {
  std::vector<Case> cases;
  std::mt19937_64 rng(seed);
  std::mt19937_64 weights_rng(seed * 7 + 3);
  for (int n = 0; n < count; n++) {
    int sym_len = rng() % 2 ? al::kSym512 : al::kSym128;
    int burst = rng() % 2 ? al::kPrf124 : al::kPrf62;
    int psdu = static_cast<int>(rng() % 4 == 0 ? 0 : 2 + rng() % 60);
    Case c = base_case("sweep-" + std::to_string(n), psdu, sym_len, burst, seed * 1000 + n);
    c.carrier_ppm = std::uniform_real_distribution<double>(-40.0, 40.0)(rng);
    c.clock_ppm = std::uniform_real_distribution<double>(-40.0, 40.0)(rng);
    c.cir_offset = std::uniform_real_distribution<double>(-0.5, 0.5)(rng);
    c.drift_known = (rng() % 3 != 0);
    if (psdu > 0 && rng() % 2) {
      c.noise = true;
      c.ebn0_db = 8.0;
      c.expect_clean = false;
    }

    // New weights in the search or after the SFD in two frames of three, from a generator of
    // their own so the frames stay those of earlier sweeps
    c.timing_known = weights_rng() % 3 != 0;
    int load = static_cast<int>(weights_rng() % 3);
    if (load > 0) {
      c.reload = load == 1 ? Case::Reload::kSearch : Case::Reload::kData;
      c.first_peak = std::uniform_real_distribution<double>(1.0, 2.0)(weights_rng);
      c.reload_peak = std::uniform_real_distribution<double>(1.0, 2.0)(weights_rng);
      c.reload_lead = 100 + static_cast<int>(weights_rng() % 900);
      c.soft_range = false;
    }
    cases.push_back(c);
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  int sweep = 0;
  uint64_t sweep_seed = 1;
  bool trace = false;
  const char* only = nullptr;
  int shard = 0;
  int shards = 1;
  for (int n = 1; n < argc; n++) {
    if (std::strcmp(argv[n], "--sweep") == 0 && n + 1 < argc) sweep = std::atoi(argv[++n]);
    if (std::strcmp(argv[n], "--seed") == 0 && n + 1 < argc) sweep_seed = std::strtoull(argv[++n], nullptr, 0);
    if (std::strcmp(argv[n], "--case") == 0 && n + 1 < argc) only = argv[++n];
    if (std::strcmp(argv[n], "--trace") == 0) trace = true;
    if (std::strcmp(argv[n], "--shard") == 0 && n + 2 < argc) {
      shard = std::atoi(argv[++n]);
      shards = std::atoi(argv[++n]);
    }
  }
  if (shards < 1 || shard < 0 || shard >= shards) {
    std::printf("shard %d of %d is not a shard\n0 passed, 1 failed\n", shard, shards);
    return 1;
  }

  std::vector<Case> cases = sweep > 0 ? sweep_cases(sweep, sweep_seed) : ci_cases();
  if (only) {
    std::vector<Case> chosen;
    for (const Case& c : cases) {
      if (c.name == only) chosen.push_back(c);
    }
    cases = chosen;
  }

  // Keep every shards-th case from the shard's own, so a case is the same frame in any split
  if (shards > 1) {
    std::vector<Case> mine;
    for (size_t n = static_cast<size_t>(shard); n < cases.size(); n += static_cast<size_t>(shards)) {
      mine.push_back(cases[n]);
    }
    cases = mine;
    std::printf("shard %d of %d: %zu cases\n", shard, shards, cases.size());
  }
  int frames_ok = 0;
  {
    Bench bench(context.get());
    bench.set_trace(trace);
    for (const Case& c : cases) {
      int before = g_failures;
      bench.run(c);
      if (g_failures == before) frames_ok++;
      if (context->gotError()) break;
    }
  }
  std::printf("%d of %zu frames clean of failures\n", frames_ok, cases.size());
  std::printf("%d passed, %d failed\n", g_passes, g_failures);
  return g_failures == 0 ? 0 : 1;
}
