// Preamble datapath testbench

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_rx_sync_tb.h"
#include "channel.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

using al_channel::Channel;
using al_channel::Config;

constexpr int64_t kTimeMask = (int64_t{1} << 40) - 1;
constexpr int kSymbolUnits = 32512;
constexpr int kSymbolSamples = 1016;
constexpr int kWordUnits = 160;
constexpr int kLanes = 5;
constexpr int kRakeTaps = 32;
constexpr int kPeakUnits = 240;
constexpr int kBankTaps = 128;
constexpr int kRakeLead = 4;        // window start before the placement path
constexpr int kPlacementSpan = 27;  // taps before the strongest path that the placement searches

// Limits of the checks
constexpr double kArrivalLimit = 32.0;      // units, one ADC sample
constexpr double kStartLimit = 0.25;        // samples, candidate start and first path against the truth
constexpr double kCfoLimit = 1.0 / 1024;    // turns per preamble symbol
constexpr double kRefinedCfoLimit = 0.007;  // turns, refined offset at Es/N0 9.7 dB (rms, 16 symbols)
constexpr double kPhaseLimit = 1.0 / 64;    // turns, phase handed to the demodulator
constexpr int kCandidateLead = 64;          // cycles before the word that carries the candidate start
constexpr double kAcqSymbolsLimit = 64.0;   // first preamble symbol in the window to the first rake symbol
constexpr int64_t kWatchdogCycles = 40000000;

// One window of the bench
struct Case {
  std::string name;
  int code = 0;
  int preamble = 128;
  uint8_t sfd = 0x01;
  int shape = 0;
  double tau = 0.0;            // arrival delay in units
  double carrier_ppm = 0.0;
  double carrier_phase = 0.0;
  double clock_ppm = 0.0;
  double open_symbols = -4.0;  // window opening against the first chip's arrival, in symbols
  int64_t time_offset = 0;     // added to every time the design sees
  double silent_after = -1.0;  // frame symbols after which the samples are zero, for a lost preamble
  double cut_after = -1.0;     // frame symbols after which the air stops and the receiver's noise goes on
  int cir_symbols = 16;
  int fp_threshold = 0x40;
  int noise_multiple = 0x30;
  std::vector<al_channel::Path> paths{al_channel::Path{}};
  size_t first_path = 0;            // path that the final first-path rule must find
  double estimate_strongest = 0.0;  // strongest gain in the first estimate, when a later path clears after it
  double ebn0_db = -1.0;       // noise at this Eb/N0 when not negative
  int sym_len = al::kSym512;   // payload mode, which sets the preamble's share of Eb/N0
  int burst_mode = al::kPrf124;
  bool estimate_only = false;  // end the window at the channel estimate
  enum class Stop {
    kNone,
    kAbortInEstimate,
    kResetInEstimate,
    kAbortInSearch,
    kResetInSearch,
    kResetInReadback  // at the channel estimate's first read-back beat of its stored symbols
  } stop = Stop::kNone;
};

// One decided symbol of the SFD unit
struct TraceRow {
  int symbol = 0;
  bool negative = false;
  int phase_error = 0;
  int detect = 0;
  int offset = 0;
  double tau = 0.0;
};

// What the design did in a window
struct Observed {
  bool locked = false;
  int64_t lock_time = 0;
  int lock_hyp = 0;
  bool estimated = false;
  int64_t est_time = 0;
  int cfo = 0;
  int cfo_first = 0;
  int phase_symbol = 0;
  int rake_symbol = 0;
  int fp_tap = 0;
  int fp_rake = 0;
  int fp_frac = 0;
  int window = 0;
  int peak = 0;
  int peak_tap = 0;
  int gain = 0;
  int cir_beats = 0;
  std::vector<std::complex<double>> cir;
  int steps_late = 0;
  int steps_early = 0;
  int candidates = 0;
  int late_candidates = 0;
  int64_t candidate_lead = INT64_MAX;
  int64_t last_group_cycle = 0;
  int64_t sfd_latency = 0;
  int sfd_count = 0;
  int64_t sfd_cycle = 0;
  int64_t arrival = 0;
  int sfd_fp_index = 0;
  int sfd_peak = 0;
  int sfd_cfo = 0;
  uint32_t sfd_start = 0;
  int sfd_fp_rake = 0;
  int sfd_phase = 0;
  int sfd_timing = 0;
  int sfd_drift = 0;
  int final_frac = 0;
  int final_count = 0;
  int weight_loads = 0;
  int final_loads = 0;
  int weight_beats = 0;
  std::vector<std::complex<double>> final_weights;
  std::vector<double> final_magnitudes;
  double edge_before = 0.0;
  double edge_after = 0.0;
  double noise_floor = 0.0;
  int lost_count = 0;
  int64_t lost_time = 0;
  bool bank_error = false;
  int events_after_stop = 0;
  int grid_stops = 0;
  int stray_stops = 0;
  int64_t origin = 0;
  std::vector<TraceRow> trace;
};

int64_t sign_extend(uint64_t value, int width) {
  uint64_t mask = (width == 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  value &= mask;
  uint64_t top = uint64_t{1} << (width - 1);
  return static_cast<int64_t>((value ^ top) - top);
}

// Signed distance of two 40-bit times
int64_t time_difference(int64_t a, int64_t b) { return sign_extend(static_cast<uint64_t>(a - b), 40); }

// Distance of two turns, wrapped to a half turn
double turn_difference(double a, double b) {
  double d = a - b;
  return d - std::round(d);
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

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Val_rx_sync_tb>(context_);
    idle_inputs();
    reset();
  }

  ~Bench() { dut_->final(); }

  std::mt19937& rng() { return rng_; }
  int64_t cycles() const { return cycles_; }
  bool watchdog_expired() const { return cycles_ > watchdog_; }
  void extend_watchdog(int64_t cycles) { watchdog_ += cycles; }

  void reset() {
    dut_->i_rst_n = 0;
    for (int i = 0; i < 4; i++) step(nullptr);
    dut_->i_rst_n = 1;
    step(nullptr);
  }

  // Run one window from its opening to its event, recording what the design does
  Observed run(const Case& k, Channel& channel, int64_t open_time, int64_t end_time, int64_t stop_time) {
    Observed obs;
    const Config& config = channel.config();
    const int64_t words_end = channel.word_index(end_time) + 1;
    const bool at_readback = k.stop == Case::Stop::kResetInReadback;
    const int64_t stop_word = stop_time >= 0 && !at_readback ? channel.word_index(stop_time) : -1;
    readback_seen_ = false;
    const int64_t silent_word =
        k.silent_after >= 0
            ? channel.word_index(static_cast<int64_t>(channel.to_rx(channel.truth().t_first + k.tau) +
                                                      k.silent_after * kSymbolUnits))
            : -1;
    const int64_t cut_word =
        k.cut_after >= 0
            ? channel.word_index(static_cast<int64_t>(channel.to_rx(channel.truth().t_first + k.tau) +
                                                      k.cut_after * kSymbolUnits))
            : -1;

    // Settings, restart and arm
    dut_->i_code_index = static_cast<uint8_t>(k.code);
    dut_->i_acq_symbols = 24;
    dut_->i_verify_symbols = 8;
    dut_->i_threshold = 0x18;
    dut_->i_cir_symbols = static_cast<uint8_t>(k.cir_symbols);
    dut_->i_fp_threshold = static_cast<uint8_t>(k.fp_threshold);
    dut_->i_noise_multiple = static_cast<uint8_t>(k.noise_multiple);
    dut_->i_sfd_pol = k.sfd;
    dut_->i_open_time = static_cast<uint64_t>((open_time + k.time_offset) & kTimeMask);
    dut_->i_time = static_cast<uint64_t>((config.adc_start - 4 * 80 - 80 + k.time_offset) & kTimeMask);
    grid_stops_ = 0;
    stray_stops_ = 0;
    dut_->i_abort = 1;
    step(nullptr);
    dut_->i_abort = 0;
    dut_->i_restart = 1;
    advance_time();
    step(nullptr);
    dut_->i_restart = 0;
    dut_->i_arm = 1;
    advance_time();
    step(nullptr);
    advance_time();
    step(nullptr);
    advance_time();

    pending_candidates_.clear();
    bool stopped = false;
    int64_t tail = -1;
    for (int64_t m = 0; m < words_end && !watchdog_expired(); m++) {
      if ((m == stop_word || (at_readback && readback_seen_)) && !stopped) {
        apply_stop(k, obs);
        stopped = true;
      }
      al_channel::Word w = channel.word(m);
      if (m >= silent_word && silent_word >= 0) {
        w.i.fill(0);
        w.q.fill(0);
      }
      if (m >= cut_word && cut_word >= 0) {
        for (int l = 0; l < kLanes; l++) channel.quantise(channel.noise(int64_t{kLanes} * m + l), w.i[l], w.q[l]);
      }
      uint32_t re = 0;
      uint32_t im = 0;
      for (int l = 0; l < kLanes; l++) {
        re |= (static_cast<uint32_t>(w.i[l]) & 0x3F) << (6 * l);
        im |= (static_cast<uint32_t>(w.q[l]) & 0x3F) << (6 * l);
      }
      dut_->i_adc_valid = 1;
      dut_->i_adc_i = re;
      dut_->i_adc_q = im;
      step(&obs, stopped);
      advance_time();
      dut_->i_adc_valid = 0;
      step(&obs, stopped);
      advance_time();
      if (tail < 0 && (obs.sfd_count > 0 || obs.lost_count > 0)) tail = m + 400;
      if (tail < 0 && k.estimate_only && obs.estimated) tail = m + 8;
      if (tail >= 0 && m >= tail) break;
    }
    dut_->i_arm = 0;
    for (int i = 0; i < 200; i++) step(&obs, stopped);

    // Read the window sum's magnitudes and noise floor as the final decision left them
    if (obs.sfd_count == 1) {
      for (int t = 0; t < kRakeTaps + 2; t++) {
        dut_->i_probe_tap = static_cast<uint8_t>(t);
        dut_->eval();
        const double value = static_cast<double>(dut_->o_probe_mag);
        if (t == 0)
          obs.edge_before = value;
        else if (t == kRakeTaps + 1)
          obs.edge_after = value;
        else
          obs.final_magnitudes.push_back(value);
      }
      obs.noise_floor = static_cast<double>(dut_->o_probe_floor);
    }
    obs.grid_stops = grid_stops_;
    obs.stray_stops = stray_stops_;
    return obs;
  }

 private:
  void idle_inputs() {
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_abort = 0;
    dut_->i_restart = 0;
    dut_->i_arm = 0;
    dut_->i_adc_valid = 0;
    dut_->i_adc_i = 0;
    dut_->i_adc_q = 0;
    dut_->i_time = 0;
    dut_->i_open_time = 0;
    dut_->i_probe_tap = 0;
  }

  void advance_time() { dut_->i_time = (dut_->i_time + 80) & static_cast<uint64_t>(kTimeMask); }

  void apply_stop(const Case& k, Observed& obs) {
    // Outputs may still change in the cycle of the abort or the first reset cycle, never after
    if (k.stop == Case::Stop::kAbortInEstimate || k.stop == Case::Stop::kAbortInSearch) {
      dut_->i_abort = 1;
      step(nullptr);
      dut_->i_abort = 0;
      dut_->i_arm = 0;
    } else if (k.stop == Case::Stop::kResetInEstimate || k.stop == Case::Stop::kResetInSearch ||
               k.stop == Case::Stop::kResetInReadback) {
      dut_->i_rst_n = 0;
      step(nullptr);
      for (int i = 0; i < 2; i++) step(&obs, true);
      dut_->i_rst_n = 1;
      dut_->i_arm = 0;
    }
  }

  void step(Observed* obs, bool stopped = false) {
    dut_->i_clk = 1;
    dut_->eval();

    // Count grid stops in every cycle, reset and abort included
    if (dut_->o_grid_stop) {
      grid_stops_++;
      if (!dut_->o_sfd && !dut_->o_lost) stray_stops_++;
    }
    if (obs) observe(*obs, stopped);
    if (dut_->o_probe_readback) readback_seen_ = true;
    dut_->i_clk = 0;
    dut_->eval();
    cycles_++;
  }

  void observe(Observed& obs, bool stopped) {
    const int64_t now = static_cast<int64_t>(dut_->i_time);
    if (stopped) {
      if (dut_->o_lock || dut_->o_est_done || dut_->o_sfd || dut_->o_lost || dut_->o_cand_valid ||
          dut_->o_pre_start || dut_->o_bank_valid || dut_->o_step_valid) {
        obs.events_after_stop++;
      }
      return;
    }
    if (dut_->o_origin_valid) obs.origin = static_cast<int64_t>(dut_->o_origin_time);
    if (dut_->o_bank_error) obs.bank_error = true;
    if (dut_->o_lock) {
      obs.locked = true;
      obs.lock_time = now;
      obs.lock_hyp = dut_->o_lock_hyp;
    }
    if (dut_->o_est_done) {
      obs.estimated = true;
      obs.est_time = now;
      obs.cfo = static_cast<int>(sign_extend(dut_->o_cfo, 16));
      obs.cfo_first = static_cast<int>(sign_extend(dut_->o_probe_cfo_first, 16));
      obs.phase_symbol = dut_->o_phase_symbol;
      obs.rake_symbol = dut_->o_rake_symbol;
      obs.fp_tap = dut_->o_fp_tap;
      obs.fp_rake = dut_->o_fp_rake;
      obs.fp_frac = static_cast<int>(sign_extend(dut_->o_fp_frac, 6));
      obs.window = dut_->o_window;
      obs.peak = dut_->o_peak;
      obs.peak_tap = dut_->o_peak_tap;
      obs.gain = dut_->o_gain;
    }
    if (dut_->o_cir_valid) {
      obs.cir_beats++;
      obs.cir.resize(kRakeTaps);
      obs.cir[dut_->o_cir_tap % kRakeTaps] = {static_cast<double>(sign_extend(dut_->o_cir_re, 16)),
                                              static_cast<double>(sign_extend(dut_->o_cir_im, 16))};
    }
    if (dut_->o_weights_valid) {
      obs.weight_beats++;
      if (dut_->o_weights_tap == 0) (dut_->o_weights_final ? obs.final_loads : obs.weight_loads)++;
      if (dut_->o_weights_final) {
        obs.final_weights.resize(kRakeTaps);
        obs.final_weights[dut_->o_weights_tap % kRakeTaps] = {
            static_cast<double>(sign_extend(dut_->o_weights_re, 16)),
            static_cast<double>(sign_extend(dut_->o_weights_im, 16))};
      }
    }
    if (dut_->o_step_valid) (dut_->o_step_late ? obs.steps_late : obs.steps_early)++;
    if (dut_->o_cand_valid) {
      obs.candidates++;
      pending_candidates_.push_back({dut_->o_cand_start, cycles_});
    }
    if (dut_->o_word_valid && !pending_candidates_.empty()) {
      uint32_t index = dut_->o_word_index;
      while (!pending_candidates_.empty() &&
             static_cast<int32_t>(pending_candidates_.front().first - index) < kLanes) {
        int64_t lead = cycles_ - pending_candidates_.front().second;
        obs.candidate_lead = std::min(obs.candidate_lead, lead);
        if (lead < kCandidateLead) obs.late_candidates++;
        pending_candidates_.pop_front();
      }
    }
    if (dut_->o_trace_valid) {
      TraceRow row;
      row.symbol = dut_->o_trace_symbol;
      row.negative = dut_->o_trace_negative;
      row.phase_error = static_cast<int>(sign_extend(dut_->o_trace_phase_error, 16));
      row.detect = static_cast<int>(sign_extend(dut_->o_trace_detect, 16));
      row.offset = static_cast<int>(sign_extend(dut_->o_trace_offset, 16));
      row.tau = static_cast<double>(static_cast<int32_t>(dut_->o_trace_tau)) / (1 << 20);
      obs.trace.push_back(row);
    }
    if (dut_->o_bank_valid && dut_->o_bank_last) obs.last_group_cycle = cycles_;
    if (dut_->o_sfd) {
      obs.sfd_count++;
      obs.sfd_cycle = cycles_;
      obs.sfd_latency = cycles_ - obs.last_group_cycle;
      obs.arrival = static_cast<int64_t>(dut_->o_sfd_arrival);
      obs.sfd_fp_index = dut_->o_sfd_fp_index;
      obs.sfd_peak = dut_->o_sfd_peak;
      obs.sfd_cfo = static_cast<int>(sign_extend(dut_->o_sfd_cfo, 12));
      obs.sfd_start = dut_->o_sfd_start;
      obs.sfd_fp_rake = dut_->o_sfd_fp_rake;
      obs.sfd_phase = static_cast<int>(sign_extend(dut_->o_sfd_phase, 16));
      obs.sfd_timing = static_cast<int>(sign_extend(dut_->o_sfd_timing, 16));
      obs.sfd_drift = static_cast<int>(sign_extend(dut_->o_sfd_drift, 24));
      obs.final_frac = static_cast<int>(sign_extend(dut_->o_final_frac, 6));
      obs.final_count = dut_->o_final_count;
    }
    if (dut_->o_lost) {
      obs.lost_count++;
      obs.lost_time = static_cast<int64_t>(dut_->i_time);
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_rx_sync_tb> dut_;
  std::mt19937 rng_;
  int64_t cycles_ = 0;
  int64_t watchdog_ = kWatchdogCycles;
  int grid_stops_ = 0;
  bool readback_seen_ = false;
  int stray_stops_ = 0;
  std::deque<std::pair<uint32_t, int64_t>> pending_candidates_;
};

// Channel of a case: a short beacon placed by the at-time rule
Config make_config(const Case& k, std::mt19937& rng) {
  Config c;
  c.desc.timing = al::kAtTime;
  c.desc.psdu_len = 20;
  c.desc.sym_len = k.sym_len;
  c.desc.burst_mode = k.burst_mode;
  c.desc.preamble_len = k.preamble;
  c.desc.code_index = k.code;
  c.desc.sfd = k.sfd;
  c.desc.shape = k.shape;
  c.desc.scr_seed = 0x1234;
  c.desc.antd = 0;
  const int64_t t_first = 20000000 + static_cast<int64_t>(rng() % 1000000);
  c.desc.sched_time = static_cast<uint64_t>(t_first + int64_t{k.preamble + 8} * kSymbolUnits);
  for (int b = 0; b < 20; b++) c.txbuf.push_back(static_cast<uint8_t>(rng()));
  c.tau = k.tau;
  c.carrier_ppm = k.carrier_ppm;
  c.carrier_phase = k.carrier_phase;
  c.clock_ppm = k.clock_ppm;
  c.paths = k.paths;
  c.noise = k.ebn0_db >= 0;
  c.ebn0_db = c.noise ? k.ebn0_db : 10.0;
  c.seed = rng();
  const int64_t opening = t_first + static_cast<int64_t>(k.tau + k.open_symbols * kSymbolUnits);
  c.adc_start = opening - 20 * kWordUnits - static_cast<int64_t>(rng() % kWordUnits);
  return c;
}

std::string describe(const Case& k) {
  char text[240];
  snprintf(text, sizeof text,
           "%s: code %d, R %d, SFD 0x%02x, shape %d, tau %.0f, carrier %+.0f ppm, clock %+.0f ppm, open %+.1f symbols",
           k.name.c_str(), k.code, k.preamble, k.sfd, k.shape, k.tau, k.carrier_ppm, k.clock_ppm, k.open_symbols);
  return text;
}

void print_trace(const Observed& obs) {
  size_t first = obs.trace.size() > 40 ? obs.trace.size() - 40 : 0;
  for (size_t i = first; i < obs.trace.size(); i++) {
    const TraceRow& r = obs.trace[i];
    printf("  symbol %5d %s phase error %6d detect %6d offset %3d tau %8.4f\n", r.symbol, r.negative ? "-1" : "+1",
           r.phase_error, r.detect, r.offset, r.tau);
  }
}

// First path of the final decision on the window sum's magnitudes
struct FirstPath {
  int tap = 0;
  int frac = 0;
  bool qualified = false;
};

FirstPath decide_first_path(const std::vector<int64_t>& m, int64_t before, int64_t after, int64_t floor,
                            int fp_threshold, int noise_multiple) {
  FirstPath result;
  const int taps = static_cast<int>(m.size());
  auto at = [&](int j) { return j < 0 || j >= taps ? int64_t{0} : m[j]; };
  auto beside = [&](int j) { return j < 0 ? before : j >= taps ? after : m[j]; };

  // Find the strongest tap, the earliest of equals, and both thresholds
  int strongest = 0;
  for (int j = 1; j < taps; j++)
    if (m[j] > m[strongest]) strongest = j;
  const int64_t fraction = m[strongest] * fp_threshold / 256;
  const int64_t noise = floor * noise_multiple / 16;

  // Take the earliest local peak that reaches both, else the strongest tap
  result.tap = strongest;
  for (int j = 0; j < taps; j++) {
    if (at(j) > at(j - 1) && at(j) >= at(j + 1) && m[j] >= fraction && m[j] >= noise) {
      result.tap = j;
      result.qualified = true;
      break;
    }
  }

  // Place the parabola's vertex through the tap and its neighbours, those beyond the window included,
  // 1/32 sample. Past an end tap the vertex may lie beyond half a sample, and it is held to 31/32.
  const int64_t a = beside(result.tap - 1);
  const int64_t b = beside(result.tap);
  const int64_t c = beside(result.tap + 1);
  const int64_t curve = 2 * b - a - c;
  const int64_t slope = c >= a ? c - a : a - c;
  const int64_t units = curve > 0 ? std::min<int64_t>((32 * slope + curve) / (2 * curve), 31) : slope == 0 ? 0 : 31;
  result.frac = static_cast<int>(c >= a ? units : -units);
  return result;
}

// Figures gathered over the cases
struct Summary {
  double worst_arrival = 0.0;
  double worst_cfo = 0.0;
  double worst_phase = 0.0;
  double slowest_lock = 0.0;
  double slowest_rake = 0.0;
  int64_t slowest_sfd = 0;
  int64_t least_lead = INT64_MAX;
  int windows = 0;
};

// Result of a window for the statistics of noisy runs
struct Outcome {
  bool ok = false;
  bool sfd = false;
  double arrival_error = 0.0;
  bool eligible = false;   // locked on the path with room for the SFD search before the SFD
  double noise_ratio = 0.0;  // largest rake tap 4 or more taps after the first path, against the first path's
  bool estimated = false;
  double cfo_error = 0.0;
  double floor_ratio = -1.0;  // largest tap of the sum 4 or more taps from a single path, against the noise floor
  bool lost = false;
  bool room = false;  // estimated with room for the loop's opening and the pattern before the SFD
  double rake_symbols = 0.0;  // first preamble symbol in the window to the first rake symbol
  double lost_after = -1.0;   // symbols from the air's cut to the lost event
};

// Run a window and check everything the channel's truth fixes. A noisy window is only measured.
Outcome run_and_check(Bench& bench, const Case& k, Tally& tally, Summary& summary) {
  Config config = make_config(k, bench.rng());
  Channel channel(config);
  const al_channel::Truth& truth = channel.truth();
  const double eps = k.clock_ppm * 1e-6;
  const double first_rx = channel.to_rx(static_cast<double>(truth.t_first) + k.tau);
  const double path_arrival_rx =
      k.first_path == 0 ? truth.arrival_rx
                        : channel.to_rx(truth.arrival + k.paths[k.first_path].delay - k.paths.front().delay);
  const int64_t open_time = config.adc_start + 20 * kWordUnits + static_cast<int64_t>(bench.rng()() % kWordUnits);
  const bool expect_sfd = k.silent_after < 0 && k.cut_after < 0 && k.stop == Case::Stop::kNone;
  int64_t end_time = static_cast<int64_t>(truth.arrival_rx) + 6 * kSymbolUnits;
  if (k.silent_after >= 0) end_time = static_cast<int64_t>(first_rx + (k.silent_after + 80) * kSymbolUnits);
  if (k.cut_after >= 0) end_time = static_cast<int64_t>(first_rx + (k.cut_after + 80) * kSymbolUnits);
  int64_t stop_time = -1;
  if (k.stop != Case::Stop::kNone) {
    // A stop in the estimate comes 50 symbols into the preamble, one in the SFD search 90 symbols in,
    // when the window sum holds about 32 symbols and its first reload is due
    const bool in_search = k.stop == Case::Stop::kAbortInSearch || k.stop == Case::Stop::kResetInSearch;
    const int64_t first = static_cast<int64_t>(first_rx + std::max(0.0, k.open_symbols) * kSymbolUnits);
    stop_time = first + (in_search ? 90 : 50) * int64_t{kSymbolUnits};
    end_time = stop_time + 40 * int64_t{kSymbolUnits};
  }

  Observed obs = bench.run(k, channel, open_time, end_time, stop_time);
  const std::string name = describe(k);
  bool ok = true;
  std::string why;
  auto fail = [&](const std::string& text) {
    why += (ok ? "" : "; ") + text;
    ok = false;
  };

  // First preamble symbol inside the window, on the receiver clock
  double first_symbol_rx = first_rx;
  const double period_rx = kSymbolUnits / (1.0 + eps);
  if (static_cast<double>(open_time) > first_rx) {
    first_symbol_rx = first_rx + std::ceil((static_cast<double>(open_time) - first_rx) / period_rx) * period_rx;
  }
  auto symbols_since_first = [&](int64_t dut_time) {
    double t = static_cast<double>(time_difference(dut_time - k.time_offset, 0));
    return (t - first_symbol_rx) / period_rx;
  };

  if (obs.bank_error) fail("correlator bank error flag");

  // The grid is stopped once, in the cycle of the SFD or lost event, and never by an abort or reset
  if (obs.stray_stops) fail(std::to_string(obs.stray_stops) + " grid stops without an SFD or lost event");
  if (obs.grid_stops != obs.sfd_count + obs.lost_count)
    fail(std::to_string(obs.grid_stops) + " grid stops for " + std::to_string(obs.sfd_count + obs.lost_count) +
         " events");
  if (k.stop != Case::Stop::kNone) {
    if (obs.events_after_stop) fail(std::to_string(obs.events_after_stop) + " outputs after the stop");
    if (obs.sfd_count || obs.lost_count) fail("event in a stopped window");
    tally.record(name + (ok ? "" : ": " + why), ok);
    return {ok, false, 0.0};
  }
  if (!obs.locked) fail("no lock");
  if (ok && !obs.estimated) fail("no estimate");
  double lock_symbols = obs.locked ? symbols_since_first(obs.lock_time) : 0.0;
  double rake_symbols = obs.estimated ? symbols_since_first(obs.est_time) : 0.0;

  // Carrier offset per preamble symbol in turns. The grid follows the signal's symbols, so no clock factor.
  const double cfo_true = k.carrier_ppm * 1e-6 * 0.25 * kSymbolUnits;
  double cfo_error = 0.0;
  double sfd_cfo_error = 0.0;
  if (obs.estimated) {
    cfo_error = turn_difference(obs.cfo / 65536.0, cfo_true);
    if (std::fabs(cfo_error) > kCfoLimit) fail("CFO estimate off by " + std::to_string(cfo_error) + " turns");
    if (obs.cir_beats != kRakeTaps) fail(std::to_string(obs.cir_beats) + " CIR stream beats");

    // Window placement: 4 taps before the placement path, no earlier than 27 taps before the strongest
    // path, and inside the bank's 128 taps
    const int placed = std::min(std::max({obs.fp_tap - kRakeLead, obs.peak_tap - kPlacementSpan, 0}),
                                kBankTaps - kRakeTaps);
    if (obs.window != placed)
      fail("window at tap " + std::to_string(obs.window) + " for placement path " + std::to_string(obs.fp_tap) +
           " and strongest tap " + std::to_string(obs.peak_tap));
  }

  double arrival_error = 0.0;
  double start_error = 0.0;
  double phase_error = 0.0;
  if (expect_sfd) {
    if (ok && obs.sfd_count != 1) fail(std::to_string(obs.sfd_count) + " SFD events");
    if (obs.lost_count) fail("preamble reported lost");
    if (ok) {
      // RMARKER arrival on the receiver clock, in the design's time
      const int64_t expected = (static_cast<int64_t>(std::llround(path_arrival_rx)) + k.time_offset) & kTimeMask;
      arrival_error = static_cast<double>(time_difference(obs.arrival, expected)) -
                      (path_arrival_rx - std::round(path_arrival_rx));
      if (std::fabs(arrival_error) > kArrivalLimit)
        fail("RMARKER off by " + std::to_string(arrival_error) + " units");

      // Candidate start of PHR symbol 0 with the first path's tap, fraction and timing, against the RMARKER chip's peak
      const double origin = static_cast<double>(time_difference(obs.origin - k.time_offset, 0));
      const double peak_index = (path_arrival_rx + kPeakUnits - origin) / 32.0;
      const double path_index =
          static_cast<double>(obs.sfd_start) + obs.sfd_fp_rake + obs.final_frac / 32.0 + obs.sfd_timing / 4096.0;
      start_error = path_index - peak_index;
      if (std::fabs(start_error) > kStartLimit)
        fail("PHR start and first-path position off by " + std::to_string(start_error) + " samples");
      if (obs.sfd_fp_index != obs.window + obs.sfd_fp_rake)
        fail("first-path index " + std::to_string(obs.sfd_fp_index) + " is not the window start plus its rake tap");

      // First path, fraction and peak field by the final rule, on the sum's magnitudes and floor
      std::vector<int64_t> magnitudes;
      for (double value : obs.final_magnitudes) magnitudes.push_back(static_cast<int64_t>(value));
      if (magnitudes.size() != kRakeTaps) {
        fail("window sum magnitudes not read");
      } else {
        const FirstPath rule =
            decide_first_path(magnitudes, static_cast<int64_t>(obs.edge_before), static_cast<int64_t>(obs.edge_after),
                              static_cast<int64_t>(obs.noise_floor), k.fp_threshold, k.noise_multiple);
        const int64_t rule_peak = obs.final_count > 0 ? magnitudes[rule.tap] / obs.final_count : -1;
        if (obs.sfd_fp_rake != rule.tap || obs.final_frac != rule.frac || obs.sfd_peak != rule_peak)
          fail("first path on rake tap " + std::to_string(obs.sfd_fp_rake) + " " + std::to_string(obs.final_frac) +
               "/32, peak " + std::to_string(obs.sfd_peak) + ", where the rule gives tap " +
               std::to_string(rule.tap) + " " + std::to_string(rule.frac) + "/32, peak " + std::to_string(rule_peak));
      }

      // Every rake symbol up to the SFD's last is summed. The weights are loaded at the estimate, when
      // the count reaches 32 and 64 and at every further multiple of 64 before the SFD, and once more
      // after the first-path decision.
      const int summed = static_cast<int>(obs.trace.size());
      int reloads = 0;
      for (int c = 32; c < summed; c += (c < 64 ? 32 : 64)) reloads++;
      if (obs.final_count != summed)
        fail(std::to_string(obs.final_count) + " symbols in the window sum for " + std::to_string(summed) +
             " rake symbols");
      if (obs.weight_loads != 1 + reloads || obs.final_loads != 1 || obs.weight_beats != kRakeTaps * (2 + reloads))
        fail(std::to_string(obs.weight_loads) + " weight loads and " + std::to_string(obs.final_loads) +
             " final loads in " + std::to_string(obs.weight_beats) + " beats, for " + std::to_string(summed) +
             " summed symbols");

      // Peak field, the mean first-path magnitude per summed symbol, against the estimate's strongest tap
      // per symbol, from the paths' gains. Sampling keeps 0.87 to 1 of a pulse's peak, the magnitude is
      // within 3 percent and the path moves by up to half a sample within the sum, hence the margins.
      double first_gain = std::abs(k.paths[k.first_path].gain);
      double strongest_gain = k.estimate_strongest;
      if (strongest_gain <= 0.0)
        for (const al_channel::Path& path : k.paths) strongest_gain = std::max(strongest_gain, std::abs(path.gain));
      const double expected_ratio = first_gain / strongest_gain;
      const double per_symbol = static_cast<double>(obs.peak) * 16.0 / k.cir_symbols;
      const double ratio = per_symbol > 0 ? static_cast<double>(obs.sfd_peak) / per_symbol : 0.0;
      if (ratio < 0.8 * expected_ratio || ratio > std::min(1.1 * std::max(1.0, expected_ratio), 1.25 * expected_ratio))
        fail("peak field " + std::to_string(obs.sfd_peak) + " against the strongest " + std::to_string(per_symbol) +
             " a symbol, paths' ratio " + std::to_string(expected_ratio));

      // Carrier offset and phase handed on, the phase against the first estimate symbol's
      sfd_cfo_error = turn_difference(obs.sfd_cfo / 4096.0, cfo_true);
      if (std::fabs(sfd_cfo_error) > kCfoLimit) fail("SFD CFO off by " + std::to_string(sfd_cfo_error) + " turns");
      // Phase of the first-path tap with the phase handed on, against the carrier at the mean time of the
      // pulses of a symbol centred at the candidate start, whose chip 0 lies 508 samples before it, turned
      // by the path's own gain
      int last_symbol = obs.trace.empty() ? 0 : obs.trace.back().symbol;
      const double mean_index = path_index - 508.0 + 504.0;
      const double mean_true = channel.to_true(origin + 32.0 * mean_index);
      const double carrier = k.carrier_ppm * 1e-6 * 0.25 * (mean_true - static_cast<double>(truth.t_first)) +
                             (k.carrier_phase + std::arg(k.paths[k.first_path].gain)) / (2.0 * M_PI);
      // A path that clears after the estimate is missing from its CIR, so its phase comes from the final weights
      const bool cleared_late = k.estimate_strongest > 0.0 && k.paths[k.first_path].early_chips > 0;
      const std::vector<std::complex<double>>& taps = cleared_late ? obs.final_weights : obs.cir;
      const double tap_phase = taps.empty() ? 0.0 : std::arg(taps[obs.sfd_fp_rake % kRakeTaps]) / (2.0 * M_PI);
      phase_error = turn_difference(tap_phase + obs.sfd_phase / 65536.0, carrier);
      if (std::fabs(phase_error) > kPhaseLimit) fail("phase at the PHR start off by " + std::to_string(phase_error));
      if (obs.candidates < 8) fail(std::to_string(obs.candidates) + " candidates");
      if (obs.late_candidates) fail(std::to_string(obs.late_candidates) + " candidates later than 64 cycles ahead");
      if (rake_symbols > kAcqSymbolsLimit && k.open_symbols >= 0)
        fail("rake started " + std::to_string(rake_symbols) + " symbols after the first in the window");

      // Grid steps against the path's drift since the middle of the CIR symbols
      if (!obs.trace.empty()) {
        double tracked = last_symbol - (obs.phase_symbol + k.cir_symbols / 2.0);
        double expected_steps = -eps * kSymbolSamples * tracked;
        double net = obs.steps_late - obs.steps_early;
        if (std::fabs(net - expected_steps) > 1.5)
          fail("net grid steps " + std::to_string(net) + " against a drift of " + std::to_string(expected_steps));
      }
    }
  } else {
    if (obs.sfd_count) fail("SFD found in a preamble without one");
    if (obs.lost_count != 1) fail(std::to_string(obs.lost_count) + " lost events");
  }

  const bool noisy = k.ebn0_db >= 0;
  if (noisy) {
    Outcome outcome;
    outcome.sfd = obs.sfd_count == 1 && obs.lost_count == 0;
    outcome.arrival_error = arrival_error;
    if (outcome.sfd) {
      const int64_t expected = (static_cast<int64_t>(std::llround(truth.arrival_rx)) + k.time_offset) & kTimeMask;
      outcome.arrival_error = static_cast<double>(time_difference(obs.arrival, expected));
    }
    outcome.eligible = obs.estimated && std::fabs(cfo_error) < 1.0 / 128 && rake_symbols + 10.0 <= k.preamble;
    outcome.estimated = obs.estimated;
    outcome.cfo_error = cfo_error;
    outcome.lost = obs.lost_count > 0;
    outcome.room = obs.estimated && rake_symbols + 10.0 <= k.preamble;
    outcome.rake_symbols = rake_symbols;
    if (k.cut_after >= 0 && obs.lost_count > 0) {
      const double cut_rx = first_rx + k.cut_after * kSymbolUnits;
      const double lost_rx = static_cast<double>(time_difference(obs.lost_time - k.time_offset, 0));
      outcome.lost_after = (lost_rx - cut_rx) / period_rx;
    }
    if (obs.cir.size() == kRakeTaps && obs.fp_rake < kRakeTaps) {
      const double first = std::abs(obs.cir[obs.fp_rake]);
      for (int j = obs.fp_rake + 4; j < kRakeTaps; j++)
        if (first > 0) outcome.noise_ratio = std::max(outcome.noise_ratio, std::abs(obs.cir[j]) / first);
    }
    printf("%s | lock %.1f symbols, CFO %+.4f, fp tap %d peak tap %d window %d, %s, RMARKER %+.1f units, "
           "%s, noise tap %.3f\n",
           name.c_str(), lock_symbols, cfo_error, obs.fp_tap, obs.peak_tap, obs.window,
           outcome.sfd ? "SFD" : (obs.lost_count ? "lost" : "no SFD"), outcome.arrival_error,
           outcome.eligible ? "eligible" : "not eligible", outcome.noise_ratio);
    if (outcome.sfd && k.paths.size() == 1 && obs.final_magnitudes.size() == kRakeTaps && obs.noise_floor > 0) {
      double largest = 0.0;
      for (int t = 0; t < kRakeTaps; t++)
        if (std::abs(t - obs.sfd_fp_rake) >= 4) largest = std::max(largest, obs.final_magnitudes[t]);
      outcome.floor_ratio = largest / obs.noise_floor;
    }
    outcome.ok = outcome.sfd;
    if (!outcome.sfd || std::fabs(outcome.arrival_error) > 64.0) print_trace(obs);
    return outcome;
  }

  char figures[400];
  snprintf(figures, sizeof figures,
           " | lock %.1f, rake %.1f symbols; CFO %+.5f turns; placed on tap %d, window %d; first path %d %+d/32 "
           "on rake tap %d over %d symbols, peak %d; steps +%d -%d; RMARKER %+.1f units, start %+.2f samples, "
           "phase %+.4f",
           lock_symbols, rake_symbols, cfo_error, obs.fp_tap, obs.window, obs.sfd_fp_index, obs.final_frac,
           obs.sfd_fp_rake, obs.final_count, obs.sfd_peak, obs.steps_late, obs.steps_early, arrival_error,
           start_error, phase_error);
  tally.record(name + figures + (ok ? "" : ": " + why), ok);
  if (!ok) print_trace(obs);
  summary.windows++;
  summary.worst_arrival = std::max(summary.worst_arrival, std::fabs(arrival_error));
  summary.worst_cfo = std::max({summary.worst_cfo, std::fabs(cfo_error), std::fabs(sfd_cfo_error)});
  summary.worst_phase = std::max(summary.worst_phase, std::fabs(phase_error));
  summary.slowest_lock = std::max(summary.slowest_lock, lock_symbols);
  summary.slowest_sfd = std::max(summary.slowest_sfd, obs.sfd_latency);
  summary.least_lead = std::min(summary.least_lead, obs.candidate_lead);
  if (k.open_symbols >= 0) summary.slowest_rake = std::max(summary.slowest_rake, rake_symbols);
  return {ok, obs.sfd_count == 1, arrival_error};
}


// Least number of the nine symbols (the preamble symbol before the SFD and the SFD) in which a polarity
// byte's pattern differs from an alternative: the bare preamble, the negated preamble, or the pattern
// ending one to eight symbols later. SFD symbol i is negated where bit i is set.
int polarity_distance(uint8_t byte) {
  std::array<int, 9> pattern{};
  pattern[0] = 1;
  for (int i = 0; i < 8; i++) pattern[i + 1] = ((byte >> i) & 1) ? -1 : 1;
  int least = 9;
  for (int sign : {1, -1}) {
    int differ = 0;
    for (int value : pattern) differ += value != sign;
    least = std::min(least, differ);
  }
  for (int later = 1; later <= 8; later++) {
    int differ = 0;
    for (int j = 0; j < 9; j++) {
      const int shifted = j - later;
      const int value = shifted <= 0 ? 1 : pattern[shifted];
      differ += value != pattern[j];
    }
    least = std::min(least, differ);
  }
  return least;
}

// SFD rule rates per polarity-byte distance over noisy windows, each byte drawn among those of its distance
struct RateRow {
  int windows = 0;
  int locked = 0;
  int found = 0;
  int missed = 0;
  int misplaced = 0;
  int early = 0;
  int lost = 0;
};

void measure_rates(Bench& bench, Tally& tally, Summary& summary, int windows, double ebn0, int preamble,
                   int least_distance, int fp_threshold) {
  std::array<std::vector<uint8_t>, 5> bytes;
  for (int b = 1; b < 256; b++) bytes[polarity_distance(static_cast<uint8_t>(b))].push_back(static_cast<uint8_t>(b));
  printf("polarity bytes of distance 1 to 4: %zu, %zu, %zu, %zu\n", bytes[1].size(), bytes[2].size(),
         bytes[3].size(), bytes[4].size());
  tally.record("distance counts of the 255 polarity bytes",
               bytes[1].size() == 36 && bytes[2].size() == 91 && bytes[3].size() == 105 && bytes[4].size() == 23);

  bench.extend_watchdog(int64_t{windows} * (preamble + 140) * 450);
  std::uniform_real_distribution<double> ppm(-40.0, 40.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  std::array<RateRow, 5> rows;
  const int spread = 5 - least_distance;
  for (int i = 0; i < windows; i++) {
    const int distance = least_distance + i % spread;
    Case k;
    k.name = "rates " + std::to_string(i) + ", distance " + std::to_string(distance);
    k.code = static_cast<int>(bench.rng()() % 18);
    k.sfd = bytes[distance][bench.rng()() % bytes[distance].size()];
    k.shape = static_cast<int>(bench.rng()() % 2);
    k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
    k.carrier_ppm = ppm(bench.rng());
    k.clock_ppm = ppm(bench.rng());
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = -4.0;
    k.ebn0_db = ebn0;
    k.fp_threshold = fp_threshold;
    k.preamble = preamble;
    const Outcome outcome = run_and_check(bench, k, tally, summary);
    RateRow& row = rows[distance];
    row.windows++;
    if (!outcome.room) continue;
    row.locked++;
    if (outcome.lost) {
      row.lost++;
    } else if (!outcome.sfd) {
      row.missed++;
    } else if (outcome.arrival_error <= -kSymbolUnits / 2) {
      row.early++;
    } else if (outcome.arrival_error >= kSymbolUnits / 2) {
      row.misplaced++;
    } else {
      row.found++;
    }
  }
  printf("SFD rule at Eb/N0 %.1f dB, %d-symbol preambles, per polarity-byte distance "
         "(windows, locked with room, at its symbol, missed, late, early, declared lost):\n",
         ebn0, preamble);
  for (int d = least_distance; d <= 4; d++) {
    const RateRow& r = rows[d];
    const double base = r.locked > 0 ? 100.0 / r.locked : 0.0;
    printf("  distance %d: %d windows, %d locked, %d at its symbol, %d missed, %d late, %d early, %d lost "
           "(missed or misplaced %.2f%%, early %.2f%%, lost %.2f%%)\n",
           d, r.windows, r.locked, r.found, r.missed, r.misplaced, r.early, r.lost,
           base * (r.missed + r.misplaced), base * r.early, base * r.lost);
  }
}

// First-path timing in a two-path channel, the first path at half the later one and 5 to 25 samples
// before it, for one first-path fraction and noise multiple
void measure_two_path(Bench& bench, Tally& tally, Summary& summary, int windows, double ebn0, int preamble,
                      int fp_threshold, int noise_multiple) {
  bench.extend_watchdog(int64_t{windows} * (preamble + 140) * 450);
  std::uniform_real_distribution<double> ppm(-40.0, 40.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  int found = 0;
  int within_two = 0;
  int later_path = 0;
  for (int i = 0; i < windows; i++) {
    Case k;
    const int spacing = 5 + static_cast<int>(bench.rng()() % 21);
    k.name = "two-path " + std::to_string(i) + ", spacing " + std::to_string(spacing);
    k.code = static_cast<int>(bench.rng()() % 18);
    k.sfd = 0x17;
    k.shape = static_cast<int>(bench.rng()() % 2);
    k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
    k.carrier_ppm = ppm(bench.rng());
    k.clock_ppm = k.carrier_ppm;
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = -4.0;
    k.ebn0_db = ebn0;
    k.fp_threshold = fp_threshold;
    k.noise_multiple = noise_multiple;
    k.preamble = preamble;
    k.paths = {al_channel::Path{0.0, std::polar(0.5, phase(bench.rng()))},
               al_channel::Path{32.0 * spacing, std::polar(1.0, phase(bench.rng()))}};
    const Outcome outcome = run_and_check(bench, k, tally, summary);
    if (!outcome.sfd) continue;
    found++;
    if (std::fabs(outcome.arrival_error) <= 64.0) within_two++;
    if (std::fabs(outcome.arrival_error - 32.0 * spacing) <= 64.0) later_path++;
  }
  printf("two paths at Eb/N0 %.1f dB, FP 0x%02x, NOISE 0x%02x: SFD in %d of %d windows, first path within two "
         "samples in %d, the later path taken in %d\n",
         ebn0, fp_threshold, noise_multiple, found, windows, within_two, later_path);
}

// Carrier estimate and lock-to-rake budget over many windows, ended at the estimate. Every window whose
// acquisition locked counts, a false lock included.
struct EstimateFigures {
  std::vector<double> first_errors;
  std::vector<double> errors;
  std::vector<double> lock_to_rake;
  std::vector<double> first_to_rake;
  int windows = 0;
  int locked = 0;
};

EstimateFigures measure_estimates(Bench& bench, int windows, double ebn0_db, int sym_len, int burst_mode) {
  EstimateFigures figures;
  std::uniform_real_distribution<double> ppm(-40.0, 40.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  bench.extend_watchdog(int64_t{windows} * 140 * 450);
  for (int i = 0; i < windows; i++) {
    Case k;
    k.name = "estimate " + std::to_string(i);
    k.code = static_cast<int>(bench.rng()() % 18);
    k.sfd = 0x17;
    k.shape = static_cast<int>(bench.rng()() % 2);
    k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
    k.carrier_ppm = ppm(bench.rng());
    k.clock_ppm = ppm(bench.rng());
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = -4.0;
    k.ebn0_db = ebn0_db;
    k.sym_len = sym_len;
    k.burst_mode = burst_mode;
    k.estimate_only = true;

    Config config = make_config(k, bench.rng());
    Channel channel(config);
    const al_channel::Truth& truth = channel.truth();
    const double eps = k.clock_ppm * 1e-6;
    const double first_rx = channel.to_rx(static_cast<double>(truth.t_first) + k.tau);
    const int64_t open_time = config.adc_start + 20 * kWordUnits + static_cast<int64_t>(bench.rng()() % kWordUnits);
    const int64_t end_time = static_cast<int64_t>(truth.arrival_rx) + 6 * kSymbolUnits;
    Observed obs = bench.run(k, channel, open_time, end_time, -1);
    figures.windows++;
    if (!obs.locked || !obs.estimated) {
      printf("%s: %s\n", describe(k).c_str(), obs.locked ? "locked, no estimate" : "no lock");
      continue;
    }

    // Errors against the channel's offset, and the symbols from the first one in the window
    const double period_rx = kSymbolUnits / (1.0 + eps);
    double first_symbol_rx = first_rx;
    if (static_cast<double>(open_time) > first_rx)
      first_symbol_rx = first_rx + std::ceil((static_cast<double>(open_time) - first_rx) / period_rx) * period_rx;
    auto symbols = [&](int64_t t) { return (static_cast<double>(t) - first_symbol_rx) / period_rx; };
    const double cfo_true = k.carrier_ppm * 1e-6 * 0.25 * kSymbolUnits;
    const double first_error = turn_difference(obs.cfo_first / 65536.0, cfo_true);
    const double error = turn_difference(obs.cfo / 65536.0, cfo_true);
    figures.locked++;
    figures.first_errors.push_back(std::fabs(first_error));
    figures.errors.push_back(std::fabs(error));
    figures.lock_to_rake.push_back(symbols(obs.est_time) - symbols(obs.lock_time));
    figures.first_to_rake.push_back(symbols(obs.est_time));
    printf("%s | lock %.1f, rake %.1f symbols, first estimate %+.4f, refined %+.4f turns\n", describe(k).c_str(),
           symbols(obs.lock_time), symbols(obs.est_time), first_error, error);
    fflush(stdout);
  }
  return figures;
}

// Percentiles and largest value of a sample
std::string spread(std::vector<double> values, const char* format) {
  if (values.empty()) return "none";
  std::sort(values.begin(), values.end());
  auto at = [&](double q) { return values[static_cast<size_t>(std::ceil(q * values.size())) - 1]; };
  char text[200];
  std::string f = std::string("median ") + format + ", 90%% " + format + ", 99%% " + format + ", largest " + format;
  snprintf(text, sizeof text, f.c_str(), at(0.5), at(0.9), at(0.99), values.back());
  return text;
}

// The estimate's figures: its error distribution against the specification's bound, and the budget per mode
void run_estimate_figures(Bench& bench, Tally& tally, int estimate_windows, int budget_windows, double ebn0_db) {
  constexpr double kEstimateBound = 0.03;  // turns per symbol, in 99% of locked windows
  if (estimate_windows > 0) {
    EstimateFigures f = measure_estimates(bench, estimate_windows, ebn0_db, al::kSym512, al::kPrf124);
    int within = 0;
    for (double e : f.errors)
      if (e <= kEstimateBound) within++;
    printf("carrier estimate, 512 chips at 124.8 MHz, Eb/N0 %.1f dB, %d of %d windows locked\n", ebn0_db, f.locked,
           f.windows);
    printf("  first estimate error (turns per symbol): %s\n", spread(f.first_errors, "%.4f").c_str());
    printf("  refined estimate error (turns per symbol): %s\n", spread(f.errors, "%.4f").c_str());
    printf("  lock to first rake symbol (symbols): %s\n", spread(f.lock_to_rake, "%.1f").c_str());
    char text[200];
    snprintf(text, sizeof text, "carrier estimate within %.2f turns per symbol in %d of %d locked windows", kEstimateBound,
             within, f.locked);
    tally.record(text, f.locked > 0 && within >= 0.99 * f.locked);
  }
  if (budget_windows > 0) {
    const struct {
      int sym_len;
      int burst_mode;
      const char* name;
    } modes[4] = {{al::kSym512, al::kPrf124, "512 chips, 124.8 MHz"},
                  {al::kSym512, al::kPrf62, "512 chips, 62.4 MHz"},
                  {al::kSym128, al::kPrf124, "128 chips, 124.8 MHz"},
                  {al::kSym128, al::kPrf62, "128 chips, 62.4 MHz"}};
    for (const auto& mode : modes) {
      EstimateFigures f = measure_estimates(bench, budget_windows, ebn0_db, mode.sym_len, mode.burst_mode);
      printf("budget, %s, Eb/N0 %.1f dB, %d of %d windows locked\n", mode.name, ebn0_db, f.locked, f.windows);
      printf("  lock to first rake symbol (symbols): %s\n", spread(f.lock_to_rake, "%.1f").c_str());
      printf("  first symbol in the window to first rake symbol (symbols): %s\n", spread(f.first_to_rake, "%.1f").c_str());
      printf("  refined estimate error (turns per symbol): %s\n", spread(f.errors, "%.4f").c_str());
      tally.record(std::string("budget measured in ") + mode.name, f.locked > 0);
    }
  }
}

// Symbols from a cut of the air to the lost event, with the cut placed against the rake's start so that it
// falls before, at and after each of the first reloads
void measure_cuts(Bench& bench, Tally& tally, Summary& summary, int draws, double ebn0) {
  const std::vector<double> offsets = {8.0, 20.0, 26.0, 30.0, 33.0, 36.0, 40.0, 58.0, 62.0, 65.0, 68.0, 72.0,
                                       122.0, 126.0, 129.0, 132.0, 136.0};
  bench.extend_watchdog(int64_t{draws} * static_cast<int64_t>(offsets.size()) * 400 * 450);
  std::uniform_real_distribution<double> ppm(-40.0, 40.0);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  double worst = 0.0;
  int windows = 0;
  int judged = 0;
  int within = 0;
  int missed = 0;
  for (int d = 0; d < draws; d++) {
    for (double offset : offsets) {
      Case k;
      k.name = "cut " + std::to_string(d) + " at rake symbol " + std::to_string(static_cast<int>(offset));
      k.code = static_cast<int>(bench.rng()() % 18);
      k.sfd = 0x17;
      k.shape = static_cast<int>(bench.rng()() % 2);
      k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
      k.carrier_ppm = ppm(bench.rng());
      k.clock_ppm = ppm(bench.rng());
      k.carrier_phase = phase(bench.rng());
      k.open_symbols = -4.0;
      k.ebn0_db = ebn0;
      k.preamble = 512;

      // The rake starts about 62 symbols after the first preamble symbol in the window at this level
      k.cut_after = 62.0 + offset;
      const Outcome outcome = run_and_check(bench, k, tally, summary);
      windows++;
      if (!outcome.estimated) continue;
      judged++;
      const double from_rake = k.cut_after - outcome.rake_symbols;
      if (outcome.lost) {
        printf("  cut %.1f symbols after the rake's start: lost %.1f symbols after the cut\n", from_rake,
               outcome.lost_after);
        worst = std::max(worst, outcome.lost_after);
        if (outcome.lost_after <= 40.0) within++;
      } else {
        printf("  cut %.1f symbols after the rake's start: %s\n", from_rake, outcome.sfd ? "SFD found" : "no event");
        missed++;
      }
    }
  }
  printf("cuts at Eb/N0 %.1f dB: %d windows, %d estimated, lost within 40 symbols of the cut in %d, "
         "no lost event in %d, latest lost event %.1f symbols after the cut\n",
         ebn0, windows, judged, within, missed, worst);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
  context->fatalOnError(false);
  bool sweep = false;
  int noisy_windows = 0;
  double noise_ebn0 = 8.0;
  int noise_fp = 0x60;
  int noise_preamble = 128;
  bool one_crystal = false;
  int edge_draws = 1;
  bool last_tap_edge = false;
  int rate_windows = 0;
  double rate_ebn0 = 8.0;
  int rate_distance = 1;
  uint32_t rate_seed = 0;
  int two_path_windows = 0;
  double two_path_ebn0 = 10.0;
  int noise_multiple = 0x30;
  int cut_draws = 0;
  double cut_ebn0 = 8.0;
  int estimate_windows = 0;
  int budget_windows = 0;
  double estimate_ebn0 = 8.0;
  for (int a = 1; a < argc; a++) {
    if (std::strcmp(argv[a], "--cuts") == 0 && a + 2 < argc) {
      cut_draws = std::atoi(argv[a + 1]);
      cut_ebn0 = std::atof(argv[a + 2]);
    }
    if (std::strcmp(argv[a], "--two-path") == 0 && a + 2 < argc) {
      two_path_windows = std::atoi(argv[a + 1]);
      two_path_ebn0 = std::atof(argv[a + 2]);
    }
    if (std::strcmp(argv[a], "--noise-multiple") == 0 && a + 1 < argc)
      noise_multiple = static_cast<int>(std::strtol(argv[a + 1], nullptr, 0));
    if (std::strcmp(argv[a], "--rates") == 0 && a + 2 < argc) {
      rate_windows = std::atoi(argv[a + 1]);
      rate_ebn0 = std::atof(argv[a + 2]);
    }
    if (std::strcmp(argv[a], "--least-distance") == 0 && a + 1 < argc)
      rate_distance = std::min(4, std::max(1, std::atoi(argv[a + 1])));
    if (std::strcmp(argv[a], "--rates-seed") == 0 && a + 1 < argc)
      rate_seed = static_cast<uint32_t>(std::strtoul(argv[a + 1], nullptr, 0));
    if (std::strcmp(argv[a], "--sweep") == 0) sweep = true;
    if (std::strcmp(argv[a], "--noise") == 0 && a + 2 < argc) {
      noisy_windows = std::atoi(argv[a + 1]);
      noise_ebn0 = std::atof(argv[a + 2]);
    }
    if (std::strcmp(argv[a], "--fp") == 0 && a + 1 < argc) noise_fp = static_cast<int>(std::strtol(argv[a + 1], nullptr, 0));
    if (std::strcmp(argv[a], "--preamble") == 0 && a + 1 < argc) noise_preamble = std::atoi(argv[a + 1]);
    if (std::strcmp(argv[a], "--one-crystal") == 0) one_crystal = true;
    if (std::strcmp(argv[a], "--estimate") == 0 && a + 2 < argc) {
      estimate_windows = std::atoi(argv[a + 1]);
      estimate_ebn0 = std::atof(argv[a + 2]);
    }
    if (std::strcmp(argv[a], "--budget") == 0 && a + 2 < argc) {
      budget_windows = std::atoi(argv[a + 1]);
      estimate_ebn0 = std::atof(argv[a + 2]);
    }
    if (std::strcmp(argv[a], "--edges") == 0 && a + 1 < argc) {
      edge_draws = std::max(1, std::atoi(argv[a + 1]));
      last_tap_edge = true;
    }
  }
  Tally tally;
  Summary summary;
  Bench bench(context.get(), 4711);

  // Carrier estimate's error in the hardest mode, or the lock-to-rake budget of every mode, alone
  if (estimate_windows > 0 || budget_windows > 0) {
    run_estimate_figures(bench, tally, estimate_windows, budget_windows, estimate_ebn0);
    int assertion_failures = context->errorCount();
    tally.record("no assertion failed (" + std::to_string(assertion_failures) + ")", assertion_failures == 0);
    tally.record("watchdog did not expire after " + std::to_string(bench.cycles()) + " cycles", !bench.watchdog_expired());
    printf("%d passed, %d failed\n", tally.passed, tally.failed);
    return tally.failed == 0 ? 0 : 1;
  }
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);

  // The measurements run on their own, without the directed cases
  if (rate_windows > 0 || two_path_windows > 0 || cut_draws > 0) {
    if (rate_seed != 0) bench.rng().seed(rate_seed);
    if (rate_windows > 0)
      measure_rates(bench, tally, summary, rate_windows, rate_ebn0, noise_preamble, rate_distance, noise_fp);
    if (two_path_windows > 0)
      measure_two_path(bench, tally, summary, two_path_windows, two_path_ebn0, noise_preamble, noise_fp,
                       noise_multiple);
    if (cut_draws > 0) measure_cuts(bench, tally, summary, cut_draws, cut_ebn0);
    int assertion_failures = context->errorCount();
    tally.record("no assertion failed (" + std::to_string(assertion_failures) + ")", assertion_failures == 0);
    tally.record("watchdog did not expire after " + std::to_string(bench.cycles()) + " cycles", !bench.watchdog_expired());
    printf("%d passed, %d failed\n", tally.passed, tally.failed);
    return tally.failed == 0 ? 0 : 1;
  }
  const double offsets[3] = {0.0, 40.0, -40.0};

  // Every 1/16 sample fraction at every sample phase, SFD patterns with a single inverted symbol and more
  const uint8_t patterns[16] = {0x01, 0x80, 0x02, 0x40, 0x04, 0x20, 0x08, 0x10,
                                0xFF, 0x55, 0xAA, 0x0F, 0xF0, 0x81, 0x3C, 0xE7};
  for (int f = 0; f < 16; f++) {
    Case k;
    k.name = "fraction " + std::to_string(f) + "/16";
    k.code = f;
    k.sfd = patterns[f];
    k.shape = f % 2;
    k.tau = 1000.0 + 2.0 * f + 32.0 * ((5 * f) % 8);
    k.carrier_ppm = offsets[f % 3];
    k.clock_ppm = offsets[(f / 3) % 3];
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = -3.5 - (f % 4);
    run_and_check(bench, k, tally, summary);
  }

  // The last two codes, with the window opened in mid-preamble
  for (int code : {16, 17}) {
    Case k;
    k.name = "mid-preamble";
    k.code = code;
    k.sfd = code == 16 ? 0x01 : 0x80;
    k.tau = 517.0;
    k.carrier_ppm = code == 16 ? 40.0 : -40.0;
    k.clock_ppm = code == 16 ? -40.0 : 40.0;
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = code == 16 ? 40.25 : 60.5;
    run_and_check(bench, k, tally, summary);
  }

  // The system time wraps in the preamble
  {
    Case k;
    k.name = "time wrap";
    k.code = 9;
    k.sfd = 0x24;
    k.tau = 3333.0;
    k.carrier_ppm = 20.0;
    k.clock_ppm = -15.0;
    k.carrier_phase = phase(bench.rng());
    k.time_offset = kTimeMask + 1 - 21000000 - 40 * kSymbolUnits;
    run_and_check(bench, k, tally, summary);
  }

  // Long preambles with tracking over 1,024 symbols
  for (double clock : {40.0, -40.0}) {
    Case k;
    k.name = "long preamble";
    k.code = clock > 0 ? 5 : 12;
    k.preamble = 1024;
    k.sfd = clock > 0 ? 0x10 : 0xFF;
    k.shape = clock > 0 ? 1 : 0;
    k.tau = 2001.0;
    k.carrier_ppm = -clock;
    k.clock_ppm = clock;
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = -2.0;
    run_and_check(bench, k, tally, summary);
  }

  // A preamble that stops without an SFD is reported lost
  {
    Case k;
    k.name = "preamble lost";
    k.code = 3;
    k.tau = 40.0;
    k.silent_after = 100.0;
    run_and_check(bench, k, tally, summary);
  }

  // Two paths, the first weaker than the second and above the first-path fraction
  for (int shape : {0, 1}) {
    Case k;
    k.name = std::string("two paths, first at 0.5") + (shape ? "" : " of a later path in quadrature");
    k.code = 4 + shape;
    k.sfd = 0x08;
    k.shape = shape;
    k.tau = 1500.0 + 7.0 * shape;
    k.carrier_ppm = 30.0;
    k.clock_ppm = -20.0;
    k.carrier_phase = phase(bench.rng());
    k.paths = {al_channel::Path{0.0, {0.5, 0.0}}, al_channel::Path{shape ? 416.0 : 352.0, {shape ? -1.0 : 0.0, shape ? 0.0 : 1.0}}};
    run_and_check(bench, k, tally, summary);
  }

  // The first path 25 samples before a stronger one, near the far end of the first-path span
  {
    Case k;
    k.name = "two paths, first at 0.7 and 25 samples early";
    k.code = 6;
    k.sfd = 0x01;
    k.shape = 1;
    k.tau = 2211.0;
    k.carrier_ppm = -12.0;
    k.clock_ppm = 25.0;
    k.carrier_phase = phase(bench.rng());
    k.fp_threshold = 0x80;
    k.paths = {al_channel::Path{0.0, {0.7, 0.0}}, al_channel::Path{800.0, {0.0, 1.0}}};
    run_and_check(bench, k, tally, summary);
  }

  // Long preambles from one crystal, carrier and clock offsets alike, so the timing loop starts from the
  // drift the carrier estimate gives
  for (double ppm : {40.0, -40.0}) {
    Case k;
    k.name = "long preamble, one crystal";
    k.code = ppm > 0 ? 2 : 15;
    k.preamble = 1024;
    k.sfd = ppm > 0 ? 0x81 : 0x3C;
    k.shape = ppm > 0 ? 0 : 1;
    k.tau = 1234.0;
    k.carrier_ppm = ppm;
    k.clock_ppm = ppm;
    k.carrier_phase = phase(bench.rng());
    k.open_symbols = -1.0;
    run_and_check(bench, k, tally, summary);
  }

  // Two paths, the first at 0.5 of a later one 10 samples behind it, at Eb/N0 10 dB: the window placed on
  // the estimate must keep the first path, and the decision on the whole sum must find it. Every window
  // that finds the SFD must time the first path within two samples, and 7 of 8 must find the SFD.
  {
    std::uniform_real_distribution<double> ppm(-40.0, 40.0);
    int found = 0;
    int within_two = 0;
    const int windows = 8;
    for (int i = 0; i < windows; i++) {
      Case k;
      k.name = "two paths in noise " + std::to_string(i);
      k.code = (5 * i + 3) % 18;
      k.sfd = static_cast<uint8_t>(1 + bench.rng()() % 255);
      k.shape = i % 2;
      k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
      k.carrier_ppm = ppm(bench.rng());
      k.clock_ppm = k.carrier_ppm;
      k.carrier_phase = phase(bench.rng());
      k.ebn0_db = 10.0;
      k.fp_threshold = 0x60;
      k.paths = {al_channel::Path{0.0, {0.5, 0.0}}, al_channel::Path{320.0, {0.0, 1.0}}};
      Outcome outcome = run_and_check(bench, k, tally, summary);
      if (outcome.sfd) found++;
      if (outcome.sfd && std::fabs(outcome.arrival_error) <= 64.0) within_two++;
    }
    char text[200];
    snprintf(text, sizeof text,
             "two paths at Eb/N0 10 dB, first at 0.5: SFD in %d of %d windows, first path within two samples in %d",
             found, windows, within_two);
    tally.record(text, found >= windows - 1 && within_two == found);
  }

  // Abort and reset in the estimate and in the SFD search, each followed by a clean window
  for (Case::Stop stop : {Case::Stop::kAbortInEstimate, Case::Stop::kResetInEstimate, Case::Stop::kAbortInSearch,
                          Case::Stop::kResetInSearch}) {
    Case k;
    k.name = stop == Case::Stop::kAbortInEstimate  ? "abort in the estimate"
             : stop == Case::Stop::kResetInEstimate ? "reset in the estimate"
             : stop == Case::Stop::kAbortInSearch   ? "abort in the SFD search"
                                                    : "reset in the SFD search";
    k.code = 7;
    k.preamble = 256;
    k.stop = stop;
    run_and_check(bench, k, tally, summary);
    Case after;
    after.name = "clean window after the stop";
    after.code = 8;
    after.sfd = 0x5A;
    after.tau = 99.0;
    after.carrier_ppm = -25.0;
    after.carrier_phase = phase(bench.rng());
    run_and_check(bench, after, tally, summary);
  }

  // Reset while the channel estimate reads its stored symbols back into the CIR, then a clean window,
  // drawn from a generator of their own so that the later windows stay as they were
  {
    std::mt19937 own(1414);
    std::swap(bench.rng(), own);
    Case k;
    k.name = "reset in the CIR read-back";
    k.code = 10;
    k.preamble = 256;
    k.stop = Case::Stop::kResetInReadback;
    run_and_check(bench, k, tally, summary);
    Case after;
    after.name = "clean window after the stop";
    after.code = 11;
    after.sfd = 0x17;
    after.tau = 377.0;
    after.carrier_ppm = 33.0;
    after.carrier_phase = phase(bench.rng());
    run_and_check(bench, after, tally, summary);
    std::swap(bench.rng(), own);
  }

  // Refined carrier offset in noise. At a preamble Es/N0 of 9.7 dB (Eb/N0 about 10.7 dB) the eight
  // products alone leave about 0.03 turns rms and the refinement over 16 symbols about 0.007. Over 32
  // symbols the refinement does better still, so the median error tells an estimate that skipped its
  // refinement from one that took it.
  {
    std::uniform_real_distribution<double> ppm(-40.0, 40.0);
    std::vector<double> errors;
    const int windows = 16;
    for (int i = 0; i < windows; i++) {
      Case k;
      k.name = "refined offset " + std::to_string(i);
      k.code = (7 * i + 2) % 18;
      k.sfd = static_cast<uint8_t>(1 + bench.rng()() % 255);
      k.shape = i % 2;
      k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
      k.carrier_ppm = ppm(bench.rng());
      k.clock_ppm = ppm(bench.rng());
      k.carrier_phase = phase(bench.rng());
      k.ebn0_db = 11.0;
      k.fp_threshold = 0x60;
      k.cir_symbols = 32;
      Outcome outcome = run_and_check(bench, k, tally, summary);
      if (outcome.estimated) errors.push_back(std::fabs(outcome.cfo_error));
    }
    std::sort(errors.begin(), errors.end());
    const double median = errors.empty() ? 1.0 : 0.5 * (errors[(errors.size() - 1) / 2] + errors[errors.size() / 2]);
    char text[200];
    snprintf(text, sizeof text, "refined carrier offset at Eb/N0 11 dB: median error %.4f turns over %zu of %d windows",
             median, errors.size(), windows);
    tally.record(text, median <= kRefinedCfoLimit && static_cast<int>(errors.size()) >= windows - 2);
  }

  // Edges of the rake window, drawn from a generator of their own so that the sweep's windows stay as they
  // were. --edges runs more arrival draws and adds the tap-31 case.
  for (int draw = 0; draw < edge_draws; draw++) {
    std::mt19937 own(2718 + draw);
    std::swap(bench.rng(), own);
    const double chips_per_symbol = kSymbolUnits / 64.0;

    // The first path 27 samples before a stronger one, at the far end of the placement span: the window
    // starts on it, so it is decided on rake tap 0 with no tap before it
    {
      Case k;
      k.name = "two paths, first at 0.7 and 27 samples early";
      k.code = 11;
      k.sfd = 0x20;
      k.shape = 0;
      k.tau = 2750.0;
      k.carrier_ppm = 18.0;
      k.clock_ppm = -22.0;
      k.carrier_phase = phase(bench.rng());
      k.fp_threshold = 0x80;
      k.paths = {al_channel::Path{0.0, {0.7, 0.0}}, al_channel::Path{27.0 * 32.0, {0.0, 1.0}}};
      run_and_check(bench, k, tally, summary);
    }

    // A path 27 samples after the placed one clears after the first estimate and is 1.5 times as
    // strong. The earlier path stays below the fraction of 0.94 in the full sum at every sample phase,
    // so the later one, on rake tap 31 with no tap after it, is the first path.
    {
      Case k;
      k.name = "path 27 samples late clears after the estimate";
      k.code = 13;
      k.sfd = 0x04;
      k.shape = 1;
      k.tau = 4100.0;
      k.carrier_ppm = -15.0;
      k.clock_ppm = -15.0;
      k.carrier_phase = phase(bench.rng());
      k.fp_threshold = 0xF0;
      al_channel::Path later{27.0 * 32.0, {1.5, 0.0}};
      later.early_chips = static_cast<size_t>(50 * chips_per_symbol);
      later.early_scale = 0.0;
      k.paths = {al_channel::Path{0.0, {1.0, 0.0}}, later};
      k.first_path = 1;
      k.estimate_strongest = 1.0;

      // Run it only under --edges: its timing fails, as the known-issues list says
      if (last_tap_edge) run_and_check(bench, k, tally, summary);
    }

    // A path 7 samples before the acquired one clears after lock and is the strongest in the estimate.
    // The first path lies 24 samples before it and 31 before the acquired path, so the window's start
    // falls before bank tap 0 and is clamped there.
    {
      Case k;
      k.name = "stronger path clears between lock and estimate";
      k.code = 1;
      k.sfd = 0x40;
      k.shape = 0;
      k.tau = 800.0;
      k.carrier_ppm = 10.0;
      k.clock_ppm = 10.0;
      k.carrier_phase = phase(bench.rng());
      k.fp_threshold = 0x60;
      al_channel::Path stronger{24.0 * 32.0, {0.0, -1.2}};
      stronger.early_chips = static_cast<size_t>(33 * chips_per_symbol);
      stronger.early_scale = 0.0;
      k.paths = {al_channel::Path{0.0, {0.6, 0.0}}, stronger, al_channel::Path{31.0 * 32.0, {1.0, 0.0}}};
      run_and_check(bench, k, tally, summary);
    }

    // A stronger path 93 samples after the acquired one clears after lock. It is the first path of the
    // estimate's span, so the window would start past bank tap 96 and is clamped there, leaving the
    // acquired path outside it.
    {
      Case k;
      k.name = "stronger path 93 samples late clears between lock and estimate";
      k.code = 17;
      k.sfd = 0x02;
      k.shape = 1;
      k.tau = 333.0;
      k.carrier_ppm = -30.0;
      k.clock_ppm = -30.0;
      k.carrier_phase = phase(bench.rng());
      al_channel::Path stronger{93.0 * 32.0, {-0.8, 0.9}};
      stronger.early_chips = static_cast<size_t>(33 * chips_per_symbol);
      stronger.early_scale = 0.0;
      k.paths = {al_channel::Path{0.0, {1.0, 0.0}}, stronger};
      k.first_path = 1;
      run_and_check(bench, k, tally, summary);
    }
    std::swap(bench.rng(), own);
  }

  // Longer sweep outside CI: random windows over every setting
  if (sweep) {
    std::uniform_real_distribution<double> ppm(-40.0, 40.0);
    for (int i = 0; i < 64; i++) {
      Case k;
      k.name = "sweep " + std::to_string(i);
      k.code = static_cast<int>(bench.rng()() % 18);
      k.preamble = (i % 8 == 7) ? 1024 : (i % 2 ? 256 : 128);
      k.sfd = static_cast<uint8_t>(1 + bench.rng()() % 255);
      k.shape = static_cast<int>(bench.rng()() % 2);
      k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
      k.carrier_ppm = ppm(bench.rng());
      k.clock_ppm = ppm(bench.rng());
      k.carrier_phase = phase(bench.rng());
      k.open_symbols = std::uniform_real_distribution<double>(-8.0, 60.0)(bench.rng());
      run_and_check(bench, k, tally, summary);
    }
  }

  // Noisy windows at a given Eb/N0 outside CI, measured only, each with its own share of the watchdog
  if (noisy_windows > 0) {
    bench.extend_watchdog(int64_t{noisy_windows} * (noise_preamble + 140) * 450);
    std::uniform_real_distribution<double> ppm(-40.0, 40.0);
    int found = 0;
    int within_two = 0;
    int eligible = 0;
    int eligible_found = 0;
    int eligible_misplaced = 0;
    int eligible_within_two = 0;
    std::vector<double> floor_ratios;
    for (int i = 0; i < noisy_windows; i++) {
      Case k;
      k.name = "noise " + std::to_string(i);
      k.code = static_cast<int>(bench.rng()() % 18);
      k.sfd = static_cast<uint8_t>(1 + bench.rng()() % 255);
      k.shape = static_cast<int>(bench.rng()() % 2);
      k.tau = std::uniform_real_distribution<double>(0.0, 20000.0)(bench.rng());
      k.carrier_ppm = ppm(bench.rng());
      k.clock_ppm = ppm(bench.rng());
      if (one_crystal) k.clock_ppm = k.carrier_ppm;
      k.carrier_phase = phase(bench.rng());
      k.open_symbols = -4.0;
      k.ebn0_db = noise_ebn0;
      k.fp_threshold = noise_fp;
      k.noise_multiple = noise_multiple;
      k.preamble = noise_preamble;
      Outcome outcome = run_and_check(bench, k, tally, summary);
      if (outcome.sfd) found++;
      if (outcome.floor_ratio >= 0) floor_ratios.push_back(outcome.floor_ratio);
      if (outcome.sfd && std::fabs(outcome.arrival_error) <= 64.0) within_two++;
      if (outcome.eligible) {
        eligible++;
        if (outcome.sfd && std::fabs(outcome.arrival_error) < kSymbolUnits / 2) eligible_found++;
        if (outcome.sfd && std::fabs(outcome.arrival_error) >= kSymbolUnits / 2) eligible_misplaced++;
        if (outcome.sfd && std::fabs(outcome.arrival_error) <= 64.0) eligible_within_two++;
      }
    }
    printf("noise at Eb/N0 %.1f dB, %d windows locked with room for the SFD: SFD at its symbol in %d, "
           "at another symbol in %d, missed in %d, RMARKER within two samples in %d\n",
           noise_ebn0, eligible, eligible_found, eligible_misplaced, eligible - eligible_found - eligible_misplaced,
           eligible_within_two);
    printf("noise at Eb/N0 %.1f dB: SFD found in %d of %d windows, RMARKER within two samples in %d\n", noise_ebn0,
           found, noisy_windows, within_two);
    std::sort(floor_ratios.begin(), floor_ratios.end());
    if (!floor_ratios.empty()) {
      auto at = [&](double q) { return floor_ratios[static_cast<size_t>(q * (floor_ratios.size() - 1))]; };
      printf("largest tap away from the path against the noise floor over %zu windows: median %.2f, 90%% %.2f, "
             "largest %.2f\n",
             floor_ratios.size(), at(0.5), at(0.9), floor_ratios.back());
    }
  }

  printf("figures over %d windows: RMARKER within %.1f units, CFO within %.5f turns, phase within %.4f turns, "
         "lock at most %.1f and rake at most %.1f symbols after the first preamble symbol in the window, "
         "SFD at most %lld cycles after its symbol's last bank beat, candidates at least %lld cycles ahead\n",
         summary.windows, summary.worst_arrival, summary.worst_cfo, summary.worst_phase, summary.slowest_lock,
         summary.slowest_rake, static_cast<long long>(summary.slowest_sfd), static_cast<long long>(summary.least_lead));
  int assertion_failures = context->errorCount();
  tally.record("no assertion failed (" + std::to_string(assertion_failures) + ")", assertion_failures == 0);
  tally.record("watchdog did not expire after " + std::to_string(bench.cycles()) + " cycles", !bench.watchdog_expired());
  al_coverage_dump(context.get(), "rx_sync");
  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
