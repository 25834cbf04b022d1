// Channel model self-checks

#include <algorithm>
#include <csignal>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>
#include <vector>

#include "channel.h"

using al_channel::Channel;
using al_channel::Complex;
using al_channel::Config;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kWatchdogSeconds = 240;

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
  std::fflush(stdout);
  (ok ? passed : failed)++;
}

std::string format(const char* pattern, double a = 0, double b = 0, double c = 0, double d = 0) {
  char text[256];
  std::snprintf(text, sizeof text, pattern, a, b, c, d);
  return text;
}

void on_watchdog(int) {
  const char text[] = "FAIL watchdog: time limit reached\n0 passed, 1 failed\n";
  ssize_t written = write(STDOUT_FILENO, text, sizeof text - 1);
  (void)written;
  _exit(1);
}

// Uniform numbers for the test's own choices
struct Draw {
  uint64_t state;
  double uniform() { return static_cast<double>(al_channel::splitmix64(state++) >> 11) * 0x1.0p-53; }
  int below(int n) { return static_cast<int>(uniform() * n); }
};

double wrap_angle(double a) { return a - 2.0 * kPi * std::floor((a + kPi) / (2.0 * kPi)); }

// Beacon descriptor with a payload of random bytes
Config beacon(Draw& draw, int sym_len, int burst, int shape, int preamble, int psdu_len) {
  Config c;
  c.desc.timing = al::kAtTime;
  c.desc.psdu_len = psdu_len;
  c.desc.sym_len = sym_len;
  c.desc.burst_mode = burst;
  c.desc.preamble_len = preamble;
  c.desc.code_index = draw.below(18);
  c.desc.sfd = static_cast<uint8_t>(1 + draw.below(255));
  c.desc.shape = shape;
  c.desc.scr_seed = static_cast<uint16_t>(1 + draw.below(0x7FFF));
  c.desc.antd = static_cast<uint16_t>(draw.below(4096));
  c.desc.sched_time = 50000000 + static_cast<uint64_t>(draw.below(1 << 20));
  c.seq = static_cast<uint8_t>(draw.below(256));
  for (int b = 0; b < psdu_len; b++) c.txbuf.push_back(static_cast<uint8_t>(draw.below(256)));
  return c;
}

// Samples of a window, with the time each was taken as the test computes it
struct Capture {
  int64_t k0 = 0;
  double start = 0.0;
  double period = 32.0;
  std::vector<Complex> values;
  double time(int64_t k) const { return start + period * static_cast<double>(k); }
};

Capture capture_words(Channel& ch, int64_t m_first, int64_t m_last) {
  Capture cap;
  cap.k0 = 5 * m_first;
  cap.start = static_cast<double>(ch.config().adc_start);
  cap.period = 32.0 * (1.0 + ch.config().clock_ppm * 1e-6);
  for (int64_t m = m_first; m <= m_last; m++) {
    al_channel::Word w = ch.word(m);
    for (int lane = 0; lane < 5; lane++) cap.values.push_back({double(w.i[lane]), double(w.q[lane])});
  }
  return cap;
}

Capture capture_samples(const Channel& ch, int64_t k_first, int64_t k_last) {
  Capture cap;
  cap.k0 = k_first;
  cap.start = static_cast<double>(ch.config().adc_start);
  cap.period = 32.0 * (1.0 + ch.config().clock_ppm * 1e-6);
  for (int64_t k = k_first; k <= k_last; k++) cap.values.push_back(ch.sample(k));
  return cap;
}

// Correlate a capture with chips [lo, hi) of the frame, chip n_ref placed at true time t_ref
Complex correlate(const Capture& cap, const std::vector<int8_t>& chips, int shape, size_t lo, size_t hi,
                  size_t n_ref, double t_ref) {
  Complex sum{0.0, 0.0};
  for (size_t n = lo; n < hi; n++) {
    if (chips[n] == 0) continue;
    double tap0 = t_ref + 64.0 * (static_cast<double>(n) - static_cast<double>(n_ref));
    int64_t k_lo = static_cast<int64_t>(std::ceil((tap0 + 48.0 - cap.start) / cap.period));
    int64_t k_hi = static_cast<int64_t>(std::floor((tap0 + 432.0 - cap.start) / cap.period));
    for (int64_t k = k_lo; k <= k_hi; k++) {
      int64_t at = k - cap.k0;
      if (at < 0 || at >= static_cast<int64_t>(cap.values.size())) continue;
      sum += cap.values[static_cast<size_t>(at)] * (chips[n] * al_channel::pulse_units(shape, cap.time(k) - tap0));
    }
  }
  return sum;
}

// Peak of |correlation| over the placement, coarse grid then a parabola on a fine one
template <typename F>
double peak_of(F magnitude, double centre, double span, double coarse) {
  double best = centre;
  double best_value = -1.0;
  for (double t = centre - span; t <= centre + span; t += coarse) {
    double v = magnitude(t);
    if (v > best_value) {
      best_value = v;
      best = t;
    }
  }
  double fine = 0.5;
  double around = best;
  for (double t = around - coarse; t <= around + coarse; t += fine) {
    double v = magnitude(t);
    if (v > best_value) {
      best_value = v;
      best = t;
    }
  }
  double left = magnitude(best - fine);
  double right = magnitude(best + fine);
  double curve = left - 2.0 * best_value + right;
  if (curve < 0.0) best += 0.5 * fine * (left - right) / curve;
  return best;
}

// Matched filter over preamble and SFD, noise-free ADC words, no offsets
void check_matched_filter(Draw& draw) {
  std::printf("== matched filter on 20 fractional delays\n");
  double worst = 0.0;
  double worst_exact = 0.0;
  for (int trial = 0; trial < 20; trial++) {
    int sym_len = trial % 2 ? al::kSym512 : al::kSym128;
    Config c = beacon(draw, sym_len, trial / 2 % 2, trial / 4 % 2, 16, 4);
    c.tau = 2000.0 * draw.uniform();
    c.carrier_phase = 2.0 * kPi * draw.uniform();
    c.seed = 1000 + static_cast<uint64_t>(trial);
    int64_t t_first = static_cast<int64_t>(al::t_r_at_time(c.desc) - al::frame_span_units(c.desc));
    c.adc_start = t_first - 3000 - draw.below(20000);
    Channel ch(c);
    const al_channel::Truth& truth = ch.truth();

    // Window up to the end of the SFD
    int64_t m_last = static_cast<int64_t>(std::ceil((truth.arrival + 500.0 - c.adc_start) / 160.0));
    Capture cap = capture_words(ch, ch.first_signal_word(), m_last);
    Capture exact = capture_samples(ch, 5 * ch.first_signal_word(), 5 * m_last + 4);
    auto on_words = [&](double t) {
      return std::abs(correlate(cap, truth.chips, c.desc.shape, 0, truth.rmarker_chip, truth.rmarker_chip, t));
    };
    auto on_samples = [&](double t) {
      return std::abs(correlate(exact, truth.chips, c.desc.shape, 0, truth.rmarker_chip, truth.rmarker_chip, t));
    };
    double error = peak_of(on_words, truth.arrival, 320.0, 8.0) - truth.arrival;
    double error_exact = peak_of(on_samples, truth.arrival, 320.0, 8.0) - truth.arrival;
    worst = std::max(worst, std::fabs(error));
    worst_exact = std::max(worst_exact, std::fabs(error_exact));

    // The Gaussian pulse aliases a little at two samples a chip, which moves its peak by up to about 0.1 unit
    check(std::fabs(error) <= 1.0 && std::fabs(error_exact) <= 0.25, "matched filter " + std::to_string(trial),
          format("tau %.4f, peak %+.3f units from the true arrival on ADC words, %+.4f before the ADC", c.tau, error,
                 error_exact));
  }
  std::printf("matched filter: largest error %.3f units on ADC words, %.4f before the ADC\n", worst, worst_exact);
}

// Eb/N0 measured from the generated signal and noise
void check_ebn0(Draw& draw) {
  std::printf("== Eb/N0 from generated signal and noise\n");
  const double levels[] = {4.0, 8.0, 12.0};
  double worst = 0.0;
  for (int trial = 0; trial < 6; trial++) {
    int sym_len = trial % 2 ? al::kSym512 : al::kSym128;
    int burst = trial / 2 % 2;
    Config c = beacon(draw, sym_len, burst, trial % 3 == 2, 64, 20);
    c.tau = 500.0 * draw.uniform();
    c.noise = true;
    c.ebn0_db = levels[trial % 3];
    c.seed = 77 + static_cast<uint64_t>(trial);
    c.carrier_ppm = 80.0 * draw.uniform() - 40.0;
    c.clock_ppm = c.carrier_ppm;
    int64_t t_first = static_cast<int64_t>(al::t_r_at_time(c.desc) - al::frame_span_units(c.desc));
    c.adc_start = t_first - draw.below(50000);
    Channel ch(c);
    const al_channel::Truth& truth = ch.truth();

    // Payload energy from the whole frame's samples inside the payload's time span
    double begin = truth.t_first + 64.0 * truth.payload_first_chip + c.tau + 48.0;
    double end = truth.t_first + 64.0 * (truth.payload_first_chip + truth.payload_chips - 1) + c.tau + 432.0;
    double period = 32.0 * (1.0 + c.clock_ppm * 1e-6);
    int64_t k_lo = static_cast<int64_t>(std::ceil((begin - c.adc_start) / period));
    int64_t k_hi = static_cast<int64_t>(std::floor((end - c.adc_start) / period));
    double energy = 0.0;
    for (int64_t k = k_lo; k <= k_hi; k++) energy += std::norm(ch.signal(k));
    double eb = energy / (8.0 * c.desc.psdu_len);

    // Noise over 2,000,000 samples, as the difference of noisy and clean samples
    double noise = 0.0;
    const int64_t count = 2000000;
    for (int64_t k = 0; k < count; k++) noise += std::norm(ch.sample(k) - ch.signal(k));
    double n0 = noise / count;

    double measured = 10.0 * std::log10(eb / n0);
    double error = measured - c.ebn0_db;
    worst = std::max(worst, std::fabs(error));
    check(std::fabs(error) <= 0.1, "Eb/N0 " + std::to_string(trial),
          format("set %.1f dB, measured %.4f dB, payload energy %+.4f dB against the model's", c.ebn0_db, measured,
                 10.0 * std::log10(eb / truth.eb)));

    // Print the preamble symbol's Es/N0 at this level
    double es = truth.preamble_power * al_channel::kSymbolSamples;
    std::printf("  L %d, burst mode %d: Es/N0 of a preamble symbol %.2f dB, ADC gain %.3f\n", sym_len ? 128 : 512,
                burst, 10.0 * std::log10(es / n0), truth.gain);
  }

  // Noise from the quantised words of a noise-only window
  Config c = beacon(draw, al::kSym128, 0, 0, 64, 20);
  c.noise = true;
  c.ebn0_db = 8.0;
  c.send_frame = false;
  c.seed = 4242;
  Channel ch(c);
  double power = 0.0;
  const int64_t words = 400000;
  for (int64_t m = 0; m < words; m++) {
    al_channel::Word w = ch.word(m);
    for (int lane = 0; lane < 5; lane++) power += double(w.i[lane]) * w.i[lane] + double(w.q[lane]) * w.q[lane];
  }
  double n0 = power / (5.0 * words) / (ch.truth().gain * ch.truth().gain);
  double error = 10.0 * std::log10(ch.truth().eb / n0) - c.ebn0_db;
  worst = std::max(worst, std::fabs(error));
  check(std::fabs(error) <= 0.1, "Eb/N0 from ADC words",
        format("noise-only window of 2,000,000 samples: %+.4f dB against the set value", error));
  std::printf("Eb/N0: largest error %.4f dB\n", worst);
}

// Phase advance between preamble symbols under a carrier offset
void check_carrier(Draw& draw) {
  std::printf("== carrier offset phase advance\n");
  const double offsets[] = {40.0, -40.0, 17.3, -3.1, 25.0, -33.3};
  for (int trial = 0; trial < 6; trial++) {
    Config c = beacon(draw, al::kSym128, 0, trial % 2, 24, 4);
    c.tau = 300.0 * draw.uniform();
    c.carrier_ppm = offsets[trial];
    c.carrier_phase = 2.0 * kPi * draw.uniform();
    c.clock_ppm = trial >= 4 ? c.carrier_ppm : 0.0;
    int64_t t_first = static_cast<int64_t>(al::t_r_at_time(c.desc) - al::frame_span_units(c.desc));
    c.adc_start = t_first - 1000 - draw.below(5000);
    Channel ch(c);
    const al_channel::Truth& truth = ch.truth();
    double expected = wrap_angle(2.0 * kPi * c.carrier_ppm * 1e-6 * 0.25 * al::kPreambleSymbolUnits);

    // Rotation of every sample against the same channel without the offset
    Config still = c;
    still.carrier_ppm = 0.0;
    still.carrier_phase = 0.0;
    Channel reference(still);
    int64_t m_last = static_cast<int64_t>(std::ceil((ch.to_rx(truth.arrival) - c.adc_start) / 160.0)) + 2;
    double worst_rotation = 0.0;
    for (int64_t k = 0; k <= 5 * m_last + 4; k++) {
      double t = c.adc_start + 32.0 * k * (1.0 + c.clock_ppm * 1e-6);
      double angle = 2.0 * kPi * c.carrier_ppm * 1e-6 * 0.25 * (t - truth.t_first) + c.carrier_phase;
      Complex rotated = reference.signal(k) * Complex{std::cos(angle), std::sin(angle)};
      worst_rotation = std::max(worst_rotation, std::abs(ch.signal(k) - rotated));
    }
    std::string clock = c.clock_ppm != 0.0 ? ", clock offset the same" : "";
    check(worst_rotation < 1e-9, "carrier rotation " + std::to_string(trial),
          format("%+.1f ppm: samples against exp(j 2 pi df (t - T_first)): largest difference %.2e", c.carrier_ppm,
                 worst_rotation) + clock);

    // One correlation per preamble symbol, away from the two ends of the preamble
    Capture clean = capture_samples(ch, 0, 5 * m_last + 4);
    Capture words = capture_words(ch, 0, m_last);
    double worst_exact = 0.0;
    double worst_words = 0.0;
    Complex previous_exact;
    Complex previous_words;
    for (int r = 1; r < c.desc.preamble_len - 1; r++) {
      size_t lo = static_cast<size_t>(r) * 508;
      double t_ref = truth.t_first + c.tau;
      Complex exact = correlate(clean, truth.chips, c.desc.shape, lo, lo + 508, 0, t_ref);
      Complex quantised = correlate(words, truth.chips, c.desc.shape, lo, lo + 508, 0, t_ref);
      if (r > 1) {
        worst_exact = std::max(worst_exact, std::fabs(wrap_angle(std::arg(exact * std::conj(previous_exact)) - expected)));
        worst_words =
            std::max(worst_words, std::fabs(wrap_angle(std::arg(quantised * std::conj(previous_words)) - expected)));
      }
      previous_exact = exact;
      previous_words = quantised;
    }

    // A drifting sample grid weights each symbol's pulses a little differently
    double limit = c.clock_ppm != 0.0 ? 2e-5 : 1e-9;
    check(worst_exact < limit, "carrier phase " + std::to_string(trial),
          format("%+.1f ppm: %.5f rad a symbol expected, largest deviation %.2e rad", c.carrier_ppm, expected,
                 worst_exact) + clock);
    check(worst_words < 0.02, "carrier phase on words " + std::to_string(trial),
          format("%+.1f ppm: largest deviation %.4f rad after quantisation", c.carrier_ppm, worst_words));
  }
}

// Symbol arrivals on the receiver's clock under a sample-clock offset
void check_clock(Draw& draw) {
  std::printf("== sample-clock offset\n");
  const double offsets[] = {40.0, -40.0, 12.5};
  for (int trial = 0; trial < 3; trial++) {
    Config c = beacon(draw, al::kSym128, 1, 0, 64, 4);
    c.tau = 300.0 * draw.uniform();
    c.clock_ppm = offsets[trial];
    int64_t t_first = static_cast<int64_t>(al::t_r_at_time(c.desc) - al::frame_span_units(c.desc));
    c.adc_start = t_first - 100000 - draw.below(50000);
    Channel ch(c);
    const al_channel::Truth& truth = ch.truth();

    // Each tested symbol found on the receiver's nominal grid
    int64_t m_last = static_cast<int64_t>(std::ceil((truth.arrival_rx - c.adc_start) / 160.0)) + 2;
    Capture nominal = capture_words(ch, 0, m_last);
    nominal.period = 32.0;
    double worst = 0.0;
    double first_error = 0.0;
    double last_drift = 0.0;
    const int symbols[] = {0, 1, 31, 63, 64 + 7};
    for (int r : symbols) {
      size_t lo = static_cast<size_t>(r) * 508;
      // A rigid template fits a stretched symbol at its pulse centroid, chip 252
      double centroid = truth.t_first + c.tau + 64.0 * (lo + 252);
      double predicted = ch.to_rx(centroid) - 64.0 * 252;
      double undrifted = truth.t_first + c.tau + 64.0 * lo;
      auto magnitude = [&](double t) {
        return std::abs(correlate(nominal, truth.chips, c.desc.shape, lo, lo + 508, lo, t));
      };
      double found = peak_of(magnitude, undrifted, 160.0, 4.0);
      double error = found - predicted;
      worst = std::max(worst, std::fabs(error));
      if (r == 0) first_error = error;
      last_drift = found - undrifted;
    }
    double expected_drift = truth.arrival_rx - truth.arrival;
    check(worst <= 1.0, "clock offset " + std::to_string(trial),
          format("%+.1f ppm: symbols within %.3f units of prediction (first %.3f), SFD end drift %.1f units", c.clock_ppm,
                 worst, first_error, last_drift) +
              format(" against %.1f at the RMARKER", expected_drift));
  }
}

// Saturation against the clamp rule and against the Gaussian tail
void check_saturation(Draw& draw) {
  std::printf("== quantisation and saturation\n");
  for (int trial = 0; trial < 4; trial++) {
    Config c = beacon(draw, trial % 2 ? al::kSym512 : al::kSym128, trial / 2, trial % 2, 16, 20);
    c.tau = 100.0 * draw.uniform();
    c.carrier_ppm = 30.0;
    c.carrier_phase = draw.uniform();
    int64_t t_first = static_cast<int64_t>(al::t_r_at_time(c.desc) - al::frame_span_units(c.desc));
    c.adc_start = t_first - draw.below(5000);
    Channel ch(c);

    // Clean frame: every word against the rule recomputed from the unquantised sample
    uint64_t mismatches = 0;
    uint64_t high = 0;
    uint64_t low = 0;
    int largest = 0;
    int64_t m_last = ch.last_signal_word();
    for (int64_t m = 0; m <= m_last; m++) {
      al_channel::Word w = ch.word(m);
      for (int lane = 0; lane < 5; lane++) {
        Complex x = ch.sample(5 * m + lane) * ch.truth().gain;
        double parts[2] = {x.real(), x.imag()};
        int codes[2] = {w.i[lane], w.q[lane]};
        for (int p = 0; p < 2; p++) {
          double level = std::floor(parts[p] + 0.5);
          if (level > 31) high++;
          if (level < -32) low++;
          level = std::min(31.0, std::max(-32.0, level));
          if (codes[p] != static_cast<int>(level)) mismatches++;
          largest = std::max(largest, std::abs(codes[p]));
        }
      }
    }
    const al_channel::Stats& s = ch.stats();
    check(mismatches == 0 && s.clamped_high == high && s.clamped_low == low, "clamp rule " + std::to_string(trial),
          format("clean frame, %.0f samples, largest code %.0f: %.0f clamped, %.0f codes off the rule", double(s.samples),
                 largest, double(s.clamped_high + s.clamped_low), double(mismatches)));
  }

  // Noise only at a hot gain: clamp counts against the normal tail
  Config c = beacon(draw, al::kSym128, 0, 0, 64, 20);
  c.noise = true;
  c.ebn0_db = 8.0;
  c.send_frame = false;
  c.adc_rms = 14.0;
  c.seed = 99;
  Channel ch(c);
  for (int64_t m = 0; m < 200000; m++) ch.word(m);
  const al_channel::Stats& s = ch.stats();
  double sigma = ch.truth().gain * std::sqrt(ch.truth().n0 / 2.0);
  double tail_high = 0.5 * std::erfc((31.5 / sigma) / std::sqrt(2.0));
  double tail_low = 0.5 * std::erfc((32.5 / sigma) / std::sqrt(2.0));
  double trials = 2.0 * static_cast<double>(s.samples);
  double expected = trials * (tail_high + tail_low);
  double seen = static_cast<double>(s.clamped_high + s.clamped_low);
  double spread = std::sqrt(expected);
  check(std::fabs(seen - expected) < 5.0 * spread, "saturation tail",
        format("noise sigma %.2f LSB: %.0f clamped of %.0f values, %.1f expected", sigma, seen, trials, expected));

  // The default scale on the same noise
  c.adc_rms = 6.0;
  Channel quiet(c);
  for (int64_t m = 0; m < 200000; m++) quiet.word(m);
  std::printf("  default scale, noise only: sigma %.2f LSB, %llu clamped of %llu values\n",
              quiet.truth().gain * std::sqrt(quiet.truth().n0 / 2.0),
              static_cast<unsigned long long>(quiet.stats().clamped_high + quiet.stats().clamped_low),
              static_cast<unsigned long long>(2 * quiet.stats().samples));
}

// Repeatable words, random access and the path sum
void check_structure(Draw& draw) {
  std::printf("== determinism and paths\n");
  Config c = beacon(draw, al::kSym128, 0, 0, 16, 8);
  c.noise = true;
  c.ebn0_db = 6.0;
  c.tau = 37.25;
  c.carrier_ppm = -21.0;
  c.clock_ppm = -21.0;
  c.paths = {{0.0, {0.8, 0.1}}, {130.5, {-0.3, 0.4}}};
  c.seed = 5;
  Channel a(c);
  Channel b(c);
  int64_t first = a.first_signal_word();
  std::vector<al_channel::Word> backward(501);
  for (int64_t m = first + 500; m >= first; m--) backward[static_cast<size_t>(m - first)] = a.word(m);
  int differences = 0;
  for (int64_t m = first; m <= first + 500; m++) {
    al_channel::Word x = b.word(m);
    const al_channel::Word& y = backward[static_cast<size_t>(m - first)];
    if (x.time != y.time || x.i != y.i || x.q != y.q) differences++;
  }
  check(differences == 0, "repeatable", "same seed, words taken in opposite orders agree");

  c.seed = 6;
  Channel other(c);
  int same = 0;
  for (int64_t m = 0; m < 200; m++) {
    al_channel::Word x = a.word(m);
    al_channel::Word y = other.word(m);
    if (x.i == y.i && x.q == y.q) same++;
  }
  check(same < 5, "seeded", format("another seed: %.0f of 200 words equal", same));

  // Two paths are the sum of each alone
  Config one = c;
  one.noise = false;
  one.paths = {c.paths[0]};
  Config two = one;
  two.paths = {{0.0, c.paths[1].gain}};
  two.tau = c.tau + c.paths[1].delay;
  Config both = one;
  both.paths = c.paths;
  Channel ch_one(one);
  Channel ch_two(two);
  Channel ch_both(both);
  double worst = 0.0;
  for (int64_t k = 5 * first; k < 5 * first + 40000; k++) {
    worst = std::max(worst, std::abs(ch_both.signal(k) - ch_one.signal(k) - ch_two.signal(k)));
  }
  check(worst < 1e-12, "path sum", format("two paths against each alone: largest difference %.2e", worst));

  // A path's chips before early_chips pass at early_scale times its gain
  Config early = one;
  early.paths[0].early_chips = 6 * 508;
  early.paths[0].early_scale = 0.4;
  Config scaled = one;
  scaled.paths[0].gain *= 0.4;
  Channel ch_early(early);
  Channel ch_scaled(scaled);
  double worst_early = 0.0;
  double worst_late = 0.0;
  for (int64_t k = 5 * first + 1016; k < 5 * first + 5 * 1016; k++)
    worst_early = std::max(worst_early, std::abs(ch_early.signal(k) - ch_scaled.signal(k)));
  for (int64_t k = 5 * first + 8 * 1016; k < 5 * first + 13 * 1016; k++)
    worst_late = std::max(worst_late, std::abs(ch_early.signal(k) - ch_one.signal(k)));
  check(worst_early < 1e-12 && worst_late < 1e-12, "early scale",
        format("early symbols against the scaled path %.2e, later symbols against the path %.2e", worst_early,
               worst_late));

  // A path's chips from late_chips on pass at late_scale times its gain, also when set after the build
  Channel ch_fade(one);
  ch_fade.set_path_chips(0, 0, 1.0, 8 * 508, 0.0);
  double worst_before = 0.0;
  double largest_after = 0.0;
  for (int64_t k = 5 * first + 1016; k < 5 * first + 7 * 1016; k++)
    worst_before = std::max(worst_before, std::abs(ch_fade.signal(k) - ch_one.signal(k)));
  for (int64_t k = 5 * first + 9 * 1016; k < 5 * first + 13 * 1016; k++)
    largest_after = std::max(largest_after, std::abs(ch_fade.signal(k)));
  check(worst_before < 1e-12 && largest_after < 1e-12, "late scale",
        format("symbols before the fade against the path %.2e, largest sample after it %.2e", worst_before,
               largest_after));

  // A carrier step turns every later sample by the step's phase since its time, and none before
  Config stepped = one;
  stepped.carrier_ppm = -12.0;
  stepped.clock_ppm = 25.0;
  Config steady = stepped;
  Channel ch_steady(steady);
  Channel ch_step(stepped);
  double step_ppm = 3.69;
  double step_time = ch_step.true_time(5 * first + 6 * 1016 + 17);
  ch_step.set_carrier_step(step_ppm, step_time);
  double worst_step = 0.0;
  for (int64_t k = 5 * first + 1016; k < 5 * first + 13 * 1016; k++) {
    double since = std::max(0.0, ch_step.true_time(k) - step_time);
    double angle = 2.0 * kPi * step_ppm * 1e-6 * 0.25 * since;
    Complex expected = ch_steady.signal(k) * Complex{std::cos(angle), std::sin(angle)};
    worst_step = std::max(worst_step, std::abs(ch_step.signal(k) - expected));
  }
  check(worst_step < 1e-9, "carrier step",
        format("%+.2f ppm step against the steady carrier turned from the step's time: largest difference %.2e",
               step_ppm, worst_step));
}

}  // namespace

int main() {
  std::signal(SIGALRM, on_watchdog);
  alarm(kWatchdogSeconds);
  Draw draw{20260101};

  check_matched_filter(draw);
  check_ebn0(draw);
  check_carrier(draw);
  check_clock(draw);
  check_saturation(draw);
  check_structure(draw);

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
