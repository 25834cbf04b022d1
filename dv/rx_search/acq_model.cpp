// Acquisition model on the channel's samples

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "al_model.h"
#include "channel.h"

namespace {

constexpr int kSymbolSamples = 1016;
constexpr int kChips = 508;
constexpr int kHyps = 508;
constexpr int64_t kSymbolUnits = 32512;
constexpr int kPreambleSymbols = 128;
constexpr int kTimeoutSymbols = 90;
constexpr int kNoiseWindowSymbols = 98;
constexpr int kNear = 2;

struct Rules {
  bool float_input = false;  // unquantised samples at the ADC scale
  bool exact_magnitude = false;
  bool integer = true;       // integer magnitudes, as the hardware sums them
  int combine = 1;           // adjacent hypotheses summed at the peak
  int threshold = 24;        // sixteenths of the mean
  int verify_threshold = -1; // -1 takes the acquisition threshold
  int acq_symbols = 24;
  int verify_symbols = 8;
  bool local_verify = true;   // rank only the detected neighbourhood in a verify
  bool cumulative = false;    // the verify goes on adding to the acquisition's energies
};

struct Options {
  Rules rules;
  int mode = 1;
  double ebn0 = 8.0;
  bool ppm_fixed = false;
  double ppm = 0.0;
  int beacons = 0;
  int noise_windows = 0;
  int first = 0;
  bool verbose = false;
};

struct Cplx {
  double re = 0.0;
  double im = 0.0;
};

using Symbol = std::vector<Cplx>;

// Circular correlation of a symbol's chip sums with every code shift
Symbol correlate(const std::vector<Cplx>& samples, size_t first, const std::vector<int8_t>& chips) {
  std::vector<Cplx> x(kChips);
  for (int j = 0; j < kChips; j++) {
    x[j].re = samples[first + 2 * j].re + samples[first + 2 * j + 1].re;
    x[j].im = samples[first + 2 * j].im + samples[first + 2 * j + 1].im;
  }
  Symbol y(kHyps);
  for (int i = 0; i < kChips; i++) {
    if (chips[i] == 0) continue;
    for (int p = 0; p < kHyps; p++) {
      const Cplx& v = x[(p + i) % kChips];
      y[p].re += chips[i] * v.re;
      y[p].im += chips[i] * v.im;
    }
  }
  return y;
}

double magnitude(const Cplx& v, const Rules& r) {
  if (r.exact_magnitude) return std::hypot(v.re, v.im);
  double a = std::fabs(v.re);
  double b = std::fabs(v.im);
  if (r.integer) return std::max(a, b) + std::floor(std::min(a, b) / 2);
  return std::max(a, b) + std::min(a, b) / 2;
}

double metric(const std::vector<double>& e, int p, int combine) {
  double m = 0.0;
  int low = -((combine - 1) / 2);
  for (int d = low; d < low + combine; d++) m += e[static_cast<size_t>((p + d + kHyps) % kHyps)];
  return m;
}

int circular(int a, int b) {
  int d = ((a - b) % kHyps + kHyps) % kHyps;
  return std::min(d, kHyps - d);
}

// Peak and total of an energy memory
struct Peak {
  int hyp = 0;
  double value = 0.0;
  double sum = 0.0;
  double ratio = 0.0;  // peak over combine times the mean
};

Peak peak_of(const std::vector<double>& e, int combine, int around = -1) {
  Peak k;
  for (double v : e) k.sum += v;
  bool first = true;
  for (int p = 0; p < kHyps; p++) {
    if (around >= 0 && circular(p, around) > kNear) continue;
    double m = metric(e, p, combine);
    if (first || m > k.value) {
      k.value = m;
      k.hyp = p;
      first = false;
    }
  }
  k.ratio = k.sum > 0 ? k.value * kHyps / (combine * k.sum) : 0.0;
  return k;
}

// One window: the hypothesis energies of every symbol and the decisions on them
struct Outcome {
  bool locked = false;
  int lock_symbol = -1;  // window symbol after the verify's last one
  int lock_hyp = -1;
  int decisions = 0;
  int detections = 0;
  int failed_verifies = 0;
};

Outcome decide(const std::vector<std::vector<double>>& magnitudes, const Rules& r, int symbols) {
  Outcome out;
  std::vector<double> energy(kHyps, 0.0);
  int verify_threshold = r.verify_threshold >= 0 ? r.verify_threshold : r.threshold;
  bool verify = false;
  int count = 0;
  int detect_hyp = 0;
  for (int m = 0; m < symbols; m++) {
    bool fresh = count == 0 && !(verify && r.cumulative);
    for (int p = 0; p < kHyps; p++) energy[p] = (fresh ? 0.0 : energy[p]) + magnitudes[m][p];
    int target = verify ? r.verify_symbols : r.acq_symbols;
    if (count < target - 1) {
      count++;
      continue;
    }
    count = 0;
    out.decisions++;
    if (!verify) {
      Peak k = peak_of(energy, r.combine);
      if (16.0 * k.ratio > r.threshold) {
        verify = true;
        detect_hyp = k.hyp;
        out.detections++;
      }
      continue;
    }
    verify = false;
    Peak k = r.local_verify ? peak_of(energy, r.combine, detect_hyp) : peak_of(energy, r.combine);
    bool near = circular(k.hyp, detect_hyp) <= kNear;
    if (16.0 * k.ratio > verify_threshold && near) {
      out.locked = true;
      out.lock_symbol = m + 1;
      out.lock_hyp = k.hyp;
      return out;
    }
    out.failed_verifies++;
  }
  return out;
}

// Channel samples of one window, at the ADC scale
struct Window {
  std::vector<Cplx> samples;
  std::vector<Cplx> clean;
  std::vector<int8_t> chips;
  double first_symbol = 0.0;  // window symbols from the window's start to the first preamble chip's arrival
  double es_n0_db = 0.0;
  uint64_t clamped = 0;
};

Window make_window(const Options& o, uint64_t index, bool frame) {
  std::mt19937_64 rng(al_channel::splitmix64(index * 2 + (frame ? 0 : 0x5EED)));
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  int mode = frame ? o.mode : static_cast<int>(index % 4);
  int code = static_cast<int>(rng() % 18);
  al::Desc d;
  d.timing = al::kAtTime;
  d.sym_len = mode < 2 ? al::kSym512 : al::kSym128;
  d.burst_mode = mode % 2;
  d.preamble_len = kPreambleSymbols;
  d.psdu_len = 20;
  d.code_index = code;
  d.sfd = static_cast<uint8_t>(1 + rng() % 255);
  d.scr_seed = static_cast<uint16_t>(1 + rng() % 0x7FFF);
  double ppm = o.ppm_fixed ? o.ppm : uniform(-40.0, 40.0);
  if (o.ppm_fixed) uniform(0.0, 1.0);

  al_channel::Config c;
  c.desc = d;
  c.send_frame = frame;
  c.tau = uniform(0.0, 64.0);
  c.carrier_ppm = ppm;
  c.clock_ppm = ppm;
  c.carrier_phase = uniform(0.0, 6.2831853);
  c.noise = true;
  c.ebn0_db = o.ebn0;
  c.seed = rng();
  int64_t open_to_first = frame ? static_cast<int64_t>(uniform(1.0, 8.0) * kSymbolUnits) : 0;
  for (int b = 0; b < 1024; b++) c.txbuf.push_back(static_cast<uint8_t>(al_channel::splitmix64(index * 1024 + b) >> 56));

  // First chip at 2^24 units, the window open before it
  int64_t t_first = int64_t{1} << 24;
  c.desc.sched_time = al::frame_span_units(c.desc) + static_cast<uint64_t>(t_first);
  c.adc_start = t_first - open_to_first;
  al_channel::Channel ch(c);

  Window w;
  w.chips = al::preamble_symbol(code);
  int symbols = frame ? kTimeoutSymbols + 10 : kNoiseWindowSymbols;
  int64_t count = int64_t{symbols} * kSymbolSamples;
  w.samples.resize(static_cast<size_t>(count));
  w.clean.resize(static_cast<size_t>(count));
  double gain = ch.truth().gain;
  for (int64_t k = 0; k < count; k++) {
    al_channel::Complex s = ch.signal(k);
    al_channel::Complex x = s + ch.noise(k);
    w.clean[static_cast<size_t>(k)] = {gain * s.real(), gain * s.imag()};
    if (o.rules.float_input) {
      w.samples[static_cast<size_t>(k)] = {gain * x.real(), gain * x.imag()};
    } else {
      int8_t i = 0;
      int8_t q = 0;
      ch.quantise(x, i, q);
      w.samples[static_cast<size_t>(k)] = {static_cast<double>(i), static_cast<double>(q)};
    }
  }
  w.clamped = ch.stats().clamped_high + ch.stats().clamped_low;
  w.first_symbol = (ch.to_rx(static_cast<double>(ch.truth().t_first) + c.tau) - static_cast<double>(c.adc_start)) /
                   kSymbolUnits;
  double n0 = ch.truth().n0;
  w.es_n0_db = n0 > 0 ? 10.0 * std::log10(ch.truth().preamble_power * kSymbolSamples / n0) : 0.0;
  return w;
}

struct Totals {
  int windows = 0;
  int locked = 0;
  int wrong_locks = 0;
  double acquire_sum = 0.0;
  double acquire_max = 0.0;
  int late = 0;
  int detections = 0;
  int decisions = 0;
  int failed_verifies = 0;
  // Ratios of the first acquisition span that lies wholly inside the preamble
  std::vector<double> true_ratio;
  std::vector<double> noise_ratio;
  std::vector<double> noise_alone_ratio;
  double es_n0 = 0.0;
  uint64_t clamped = 0;
};

double quantile(std::vector<double> v, double q) {
  if (v.empty()) return 0.0;
  std::sort(v.begin(), v.end());
  size_t i = static_cast<size_t>(q * static_cast<double>(v.size() - 1) + 0.5);
  return v[std::min(i, v.size() - 1)];
}

void run_beacon(const Options& o, uint64_t index, Totals& t) {
  Window w = make_window(o, index, true);
  const Rules& r = o.rules;
  int symbols = static_cast<int>(w.samples.size() / kSymbolSamples);
  std::vector<std::vector<double>> mags(static_cast<size_t>(symbols), std::vector<double>(kHyps));
  std::vector<std::vector<double>> clean(static_cast<size_t>(symbols), std::vector<double>(kHyps));
  for (int m = 0; m < symbols; m++) {
    Symbol y = correlate(w.samples, static_cast<size_t>(m) * kSymbolSamples, w.chips);
    Symbol s = correlate(w.clean, static_cast<size_t>(m) * kSymbolSamples, w.chips);
    for (int p = 0; p < kHyps; p++) {
      mags[m][p] = magnitude(y[p], r);
      clean[m][p] = std::hypot(s[p].re, s[p].im);
    }
  }

  // Figures of the first full acquisition span inside the preamble
  int first_full = static_cast<int>(std::ceil(w.first_symbol));
  std::vector<double> energy(kHyps, 0.0);
  std::vector<double> signal(kHyps, 0.0);
  for (int m = first_full; m < first_full + r.acq_symbols && m < symbols; m++) {
    for (int p = 0; p < kHyps; p++) {
      energy[p] += mags[m][p];
      signal[p] += clean[m][p];
    }
  }
  Peak truth = peak_of(signal, r.combine);
  Peak at_truth = peak_of(energy, r.combine, truth.hyp);
  double sum = at_truth.sum;
  double noise_best = 0.0;
  for (int p = 0; p < kHyps; p++) {
    if (circular(p, truth.hyp) <= 3) continue;
    noise_best = std::max(noise_best, metric(energy, p, r.combine));
  }
  t.true_ratio.push_back(at_truth.ratio);
  t.noise_ratio.push_back(noise_best * kHyps / (r.combine * sum));

  // Decisions of the whole window up to its timeout
  int window_symbols = std::min(symbols, static_cast<int>(std::floor(w.first_symbol)) + kTimeoutSymbols);
  Outcome out = decide(mags, r, window_symbols);
  t.windows++;
  t.decisions += out.decisions;
  t.detections += out.detections;
  t.failed_verifies += out.failed_verifies;
  t.es_n0 += w.es_n0_db;
  t.clamped += w.clamped;
  double acquire = 0.0;
  if (out.locked) {
    // Truth of the lock at its own time, the path moves with the clock offset
    std::vector<double> late(kHyps, 0.0);
    for (int m = std::max(0, out.lock_symbol - r.verify_symbols); m < out.lock_symbol; m++) {
      for (int p = 0; p < kHyps; p++) late[p] += clean[m][p];
    }
    Peak now = peak_of(late, 1);
    bool right = circular(out.lock_hyp, now.hyp) <= kNear;
    acquire = out.lock_symbol - w.first_symbol;
    if (right) {
      t.locked++;
      t.acquire_sum += acquire;
      t.acquire_max = std::max(t.acquire_max, acquire);
      if (acquire > 64.0) t.late++;
    } else {
      t.wrong_locks++;
    }
  }
  if (o.verbose) {
    // Signal per symbol at the true hypothesis and its neighbours, against the noise rms
    double noise_power = 0.0;
    int mid = first_full + r.acq_symbols / 2;
    Symbol y = correlate(w.samples, static_cast<size_t>(mid) * kSymbolSamples, w.chips);
    Symbol s = correlate(w.clean, static_cast<size_t>(mid) * kSymbolSamples, w.chips);
    for (int p = 0; p < kHyps; p++) noise_power += std::pow(y[p].re - s[p].re, 2) + std::pow(y[p].im - s[p].im, 2);
    double rms = std::sqrt(noise_power / kHyps);
    std::printf("  snr by hypothesis around %d:", truth.hyp);
    for (int d = -2; d <= 2; d++) {
      std::printf(" %.2f", 20.0 * std::log10(clean[mid][(truth.hyp + d + kHyps) % kHyps] / rms + 1e-9));
    }
    std::printf(" dB\n");
    std::printf("  beacon %llu: Es/N0 %.2f dB, first symbol %.2f, true %.3f noise %.3f, %d decisions, %s",
                static_cast<unsigned long long>(index), w.es_n0_db, w.first_symbol, at_truth.ratio,
                t.noise_ratio.back(), out.decisions, out.locked ? "lock" : "no lock");
    if (out.locked) std::printf(" after %.1f symbols", acquire);
    std::printf("\n");
  }
}

void run_noise(const Options& o, uint64_t index, Totals& t) {
  Window w = make_window(o, index, false);
  const Rules& r = o.rules;
  int symbols = static_cast<int>(w.samples.size() / kSymbolSamples);
  std::vector<std::vector<double>> mags(static_cast<size_t>(symbols), std::vector<double>(kHyps));
  for (int m = 0; m < symbols; m++) {
    Symbol y = correlate(w.samples, static_cast<size_t>(m) * kSymbolSamples, w.chips);
    for (int p = 0; p < kHyps; p++) mags[m][p] = magnitude(y[p], r);
  }
  for (int m = 0; m + r.acq_symbols <= symbols; m += r.acq_symbols) {
    std::vector<double> energy(kHyps, 0.0);
    for (int s = m; s < m + r.acq_symbols; s++) {
      for (int p = 0; p < kHyps; p++) energy[p] += mags[s][p];
    }
    t.noise_alone_ratio.push_back(peak_of(energy, r.combine).ratio);
  }
  Outcome out = decide(mags, r, symbols);
  t.windows++;
  t.decisions += out.decisions;
  t.detections += out.detections;
  t.failed_verifies += out.failed_verifies;
  if (out.locked) t.wrong_locks++;
}

int parse_int(const std::string& text) { return static_cast<int>(std::strtol(text.c_str(), nullptr, 0)); }

}  // namespace

int main(int argc, char** argv) {
  Options o;
  for (int a = 1; a < argc; a++) {
    std::string word = argv[a];
    size_t eq = word.find('=');
    if (eq == std::string::npos) {
      std::fprintf(stderr, "expected key=value: %s\n", word.c_str());
      return 2;
    }
    std::string key = word.substr(0, eq);
    std::string value = word.substr(eq + 1);
    Rules& r = o.rules;
    if (key == "mode") o.mode = parse_int(value);
    else if (key == "ebn0") o.ebn0 = std::atof(value.c_str());
    else if (key == "ppm") {
      o.ppm = std::atof(value.c_str());
      o.ppm_fixed = true;
    } else if (key == "beacons") o.beacons = parse_int(value);
    else if (key == "noise") o.noise_windows = parse_int(value);
    else if (key == "first") o.first = parse_int(value);
    else if (key == "verbose") o.verbose = parse_int(value) != 0;
    else if (key == "float") r.float_input = parse_int(value) != 0;
    else if (key == "exact") r.exact_magnitude = parse_int(value) != 0;
    else if (key == "integer") r.integer = parse_int(value) != 0;
    else if (key == "combine") r.combine = parse_int(value);
    else if (key == "threshold") r.threshold = parse_int(value);
    else if (key == "verify_threshold") r.verify_threshold = parse_int(value);
    else if (key == "n") r.acq_symbols = parse_int(value);
    else if (key == "nv") r.verify_symbols = parse_int(value);
    else if (key == "local") r.local_verify = parse_int(value) != 0;
    else if (key == "cumulative") r.cumulative = parse_int(value) != 0;
    else {
      std::fprintf(stderr, "unknown key %s\n", key.c_str());
      return 2;
    }
  }
  const Rules& r = o.rules;
  std::printf("acq model: mode %d, Eb/N0 %.1f dB, %s ppm, %s input, %s magnitude, combine %d, threshold %d/%d, "
              "N %d Nv %d, %s verify%s\n",
              o.mode, o.ebn0, o.ppm_fixed ? std::to_string(o.ppm).c_str() : "random", r.float_input ? "float" : "ADC",
              r.exact_magnitude ? "exact" : "max+min/2", r.combine, r.threshold,
              r.verify_threshold >= 0 ? r.verify_threshold : r.threshold, r.acq_symbols, r.verify_symbols,
              r.local_verify ? "local" : "global", r.cumulative ? " cumulative" : "");
  std::fflush(stdout);

  Totals beacons;
  for (int i = 0; i < o.beacons; i++) run_beacon(o, static_cast<uint64_t>(o.first + i), beacons);
  if (o.beacons > 0) {
    std::printf("beacons: %d, Es/N0 %.2f dB mean, %llu clamped values, locked %d (%.1f%%), wrong locks %d, "
                "acquisition %.1f symbols mean, %.1f max, %d past 64\n",
                beacons.windows, beacons.es_n0 / beacons.windows, static_cast<unsigned long long>(beacons.clamped),
                beacons.locked, 100.0 * beacons.locked / beacons.windows, beacons.wrong_locks,
                beacons.locked ? beacons.acquire_sum / beacons.locked : 0.0, beacons.acquire_max, beacons.late);
    std::printf("  decisions %d, detections %d, failed verifies %d\n", beacons.decisions, beacons.detections,
                beacons.failed_verifies);
    std::printf("  first span ratio at the true hypothesis: 10%% %.3f, median %.3f, 90%% %.3f\n",
                quantile(beacons.true_ratio, 0.1), quantile(beacons.true_ratio, 0.5), quantile(beacons.true_ratio, 0.9));
    std::printf("  first span largest ratio elsewhere: median %.3f, 90%% %.3f, max %.3f\n",
                quantile(beacons.noise_ratio, 0.5), quantile(beacons.noise_ratio, 0.9),
                quantile(beacons.noise_ratio, 1.0));
  }
  Totals noise;
  for (int i = 0; i < o.noise_windows; i++) run_noise(o, static_cast<uint64_t>(o.first + i), noise);
  if (o.noise_windows > 0) {
    std::printf("noise windows: %d, locks %d, decisions %d, detections %d\n", noise.windows, noise.wrong_locks,
                noise.decisions, noise.detections);
    std::printf("  span ratio: median %.3f, 99%% %.3f, max %.3f\n", quantile(noise.noise_alone_ratio, 0.5),
                quantile(noise.noise_alone_ratio, 0.99), quantile(noise.noise_alone_ratio, 1.0));
  }
  return 0;
}
