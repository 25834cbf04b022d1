// Beacon receiver channel model

#include "channel.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <string>

namespace al_channel {

namespace {

constexpr double kPi = 3.14159265358979323846;

// Pulse placement and shape, in DAC samples
constexpr double kCentre = 15.0;
constexpr double kHalfSpan = 12.0;
constexpr double kSamplesPerChip = 4.0;
constexpr double kRolloff = 0.5;
constexpr double kKaiserBeta = 2.0;
constexpr double kGaussSigma = 1.8;

// Interpolation half-width around the root-raised-cosine's 0/0 point
constexpr double kSingularWidth = 1e-6;

double bessel_i0(double z) {
  double half = 0.5 * z;
  double term = 1.0;
  double sum = 1.0;
  for (int m = 1; m < 60; m++) {
    term *= (half / m) * (half / m);
    sum += term;
    if (term < 1e-18 * sum) break;
  }
  return sum;
}

double kaiser(double x) {
  double u = std::fabs(x) / kHalfSpan;
  if (u >= 1.0) return 0.0;
  static const double kEdge = bessel_i0(kKaiserBeta);
  return bessel_i0(kKaiserBeta * std::sqrt(1.0 - u * u)) / kEdge;
}

// Root-raised-cosine of unit chip period at v chips, before peak scaling
double rrc_formula(double v) {
  double b = kRolloff;
  if (v == 0.0) return 1.0 - b + 4.0 * b / kPi;
  double fourbv = 4.0 * b * v;
  return (std::sin(kPi * v * (1.0 - b)) + fourbv * std::cos(kPi * v * (1.0 + b))) /
         (kPi * v * (1.0 - fourbv * fourbv));
}

double rrc(double v) {
  double singular = 1.0 / (4.0 * kRolloff);
  double offset = std::fabs(v) - singular;

  // Interpolate across |v| = 1/(4b), where the quotient loses its digits
  if (std::fabs(offset) < kSingularWidth) {
    double below = rrc_formula(singular - kSingularWidth);
    double above = rrc_formula(singular + kSingularWidth);
    double weight = (offset + kSingularWidth) / (2.0 * kSingularWidth);
    return below + weight * (above - below);
  }
  return rrc_formula(v);
}

double rrc_peak() { return 1.0 - kRolloff + 4.0 * kRolloff / kPi; }

[[noreturn]] void refuse(const std::string& why) { throw std::invalid_argument("channel: " + why); }

}  // namespace

double pulse(int shape, double t) {
  double x = t - kCentre;
  if (!(std::fabs(x) < kHalfSpan)) return 0.0;
  if (shape == 0) return rrc(x / kSamplesPerChip) / rrc_peak() * kaiser(x);
  if (shape == 1) return std::exp(-0.5 * (x / kGaussSigma) * (x / kGaussSigma));
  return 0.0;
}

uint64_t splitmix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

Complex gaussian_pair(uint64_t key, uint64_t index) {
  // Draw two words per index, then apply Box-Muller
  uint64_t a = splitmix64(key + 0x9E3779B97F4A7C15ull * (2 * index + 1));
  uint64_t b = splitmix64(key + 0x9E3779B97F4A7C15ull * (2 * index + 2));
  double u1 = (static_cast<double>(a >> 11) + 1.0) * 0x1.0p-53;
  double u2 = static_cast<double>(b >> 11) * 0x1.0p-53;
  double radius = std::sqrt(-2.0 * std::log(u1));
  double angle = 2.0 * kPi * u2;
  return {radius * std::cos(angle), radius * std::sin(angle)};
}

Channel::Channel(const Config& config) : config_(config) {
  const al::Desc& d = config_.desc;

  // Refuse what the model does not cover
  if (!al::desc_valid(d, true)) refuse("descriptor refused by the push check");
  if (d.sts_mode != al::kStsOff) refuse("frames with an STS are not modelled");
  if (config_.paths.empty()) refuse("no path");
  for (const Path& p : config_.paths) {
    if (!(p.delay >= 0.0) || !std::isfinite(p.delay)) refuse("path delay must be finite and not negative");
    if (!std::isfinite(p.early_scale)) refuse("a path's early scale must be finite");
    if (!std::isfinite(p.late_scale)) refuse("a path's late scale must be finite");
  }
  if (!std::isfinite(config_.tau) || !std::isfinite(config_.carrier_ppm) || !std::isfinite(config_.clock_ppm) ||
      !std::isfinite(config_.carrier_step_ppm) || !std::isfinite(config_.carrier_step_time))
    refuse("delay and offsets must be finite");
  if (!(config_.adc_rms > 0.0)) refuse("adc_rms must be positive");
  if (config_.noise && d.psdu_len == 0) refuse("Eb/N0 needs a payload");
  eps_ = config_.clock_ppm * 1e-6;

  // Build the frame and place it
  std::vector<uint8_t> buffer = config_.txbuf;
  buffer.resize(1024, 0);
  truth_.chips = al::frame_chips(d, buffer.data(), config_.seq);
  truth_.psdu = al::psdu_bytes(d, buffer.data(), config_.seq);
  truth_.rmarker_chip = al::rmarker_chip_index(d);
  truth_.t_r = static_cast<int64_t>(al::t_r_at_time(d));
  truth_.t_first = truth_.t_r - static_cast<int64_t>(al::frame_span_units(d));
  for (const al::SectionSpan& span : al::frame_layout(d)) {
    if (span.section == al::kPayload) {
      truth_.payload_first_chip = span.first;
      truth_.payload_chips = span.count;
    }
  }

  // Tabulate each path's pulse for a sample clock without offset
  double earliest = config_.paths[0].delay;
  double latest = earliest;
  for (const Path& p : config_.paths) {
    earliest = std::min(earliest, p.delay);
    latest = std::max(latest, p.delay);
    PathTable table;
    table.shift = config_.tau + p.delay;
    table.first = static_cast<int64_t>(std::floor(table.shift + kPulseStartUnits));
    int64_t last = static_cast<int64_t>(std::ceil(table.shift + kPulseEndUnits));
    for (int64_t offset = table.first; offset <= last; offset++) {
      table.values.push_back(pulse_units(d.shape, static_cast<double>(offset) - table.shift));
    }
    tables_.push_back(table);
  }

  // Record the arrival and the end of the frame
  double last_chip = static_cast<double>(truth_.t_first) + kChipUnits * static_cast<double>(truth_.chips.size() - 1);
  truth_.arrival = static_cast<double>(truth_.t_r) + config_.tau + earliest;
  truth_.arrival_rx = to_rx(truth_.arrival);
  truth_.last_chip_rx = to_rx(last_chip + config_.tau + earliest);
  truth_.signal_end_rx = to_rx(last_chip + config_.tau + latest + kPulseEndUnits);

  // Measure Eb, then set the noise density and the ADC gain
  truth_.preamble_power = preamble_symbol_power();
  if (d.psdu_len > 0) {
    double energy = section_energy(truth_.payload_first_chip, truth_.payload_first_chip + truth_.payload_chips);
    truth_.eb = energy / (8.0 * d.psdu_len);
  }
  if (config_.noise) truth_.n0 = truth_.eb / std::pow(10.0, config_.ebn0_db / 10.0);
  noise_sigma_ = std::sqrt(truth_.n0 / 2.0);
  noise_key_ = splitmix64(config_.seed ^ 0x6A09E667F3BCC908ull);
  double power = truth_.preamble_power + truth_.n0;
  if (!(power > 0.0)) refuse("neither signal nor noise");
  truth_.gain = config_.adc_rms * std::sqrt(2.0 / power);
}

double Channel::true_time(int64_t k) const {
  return static_cast<double>(rx_time(k)) + kSampleUnits * static_cast<double>(k) * eps_;
}

double Channel::to_rx(double true_time) const {
  double start = static_cast<double>(config_.adc_start);
  return start + (true_time - start) / (1.0 + eps_);
}

double Channel::to_true(double rx_time) const {
  double start = static_cast<double>(config_.adc_start);
  return start + (rx_time - start) * (1.0 + eps_);
}

Complex Channel::path_sum(int64_t k, size_t chip_first, size_t chip_end) const {
  const std::vector<int8_t>& chips = truth_.chips;
  chip_end = std::min(chip_end, chips.size());
  if (chip_first >= chip_end) return {0.0, 0.0};
  int64_t offset = rx_time(k) - truth_.t_first;
  double drift = kSampleUnits * static_cast<double>(k) * eps_;
  int shape = config_.desc.shape;

  Complex sum{0.0, 0.0};
  for (size_t p = 0; p < tables_.size(); p++) {
    const PathTable& table = tables_[p];
    const Path& path = config_.paths[p];

    // Find the chips whose pulse covers this sample
    double lead = static_cast<double>(offset) + (drift - table.shift);
    int64_t low = static_cast<int64_t>(std::floor((lead - kPulseEndUnits) / kChipUnits));
    int64_t high = static_cast<int64_t>(std::ceil((lead - kPulseStartUnits) / kChipUnits));
    low = std::max<int64_t>(low, static_cast<int64_t>(chip_first));
    high = std::min<int64_t>(high, static_cast<int64_t>(chip_end) - 1);

    double real = 0.0;
    for (int64_t n = low; n <= high; n++) {
      int8_t chip = chips[static_cast<size_t>(n)];
      if (chip == 0) continue;
      int64_t whole = offset - int64_t{kChipUnits} * n;
      double value;
      if (eps_ == 0.0) {
        int64_t index = whole - table.first;
        value = index >= 0 && index < static_cast<int64_t>(table.values.size())
                    ? table.values[static_cast<size_t>(index)]
                    : 0.0;
      } else {
        value = pulse_units(shape, static_cast<double>(whole) + (drift - table.shift));
      }
      double scale = static_cast<size_t>(n) < path.early_chips ? path.early_scale : 1.0;
      if (static_cast<size_t>(n) >= path.late_chips) scale *= path.late_scale;
      real += chip * value * scale;
    }
    sum += path.gain * real;
  }

  // Rotate by the carrier offset since the first chip, and by the step since its time
  if (config_.carrier_ppm != 0.0 || config_.carrier_phase != 0.0 || config_.carrier_step_ppm != 0.0) {
    double rate = config_.carrier_ppm * 1e-6 * kCarrierCyclesPerUnit;
    double cycles = std::fmod(rate * static_cast<double>(offset), 1.0) + rate * drift;
    double since_step = true_time(k) - config_.carrier_step_time;
    if (config_.carrier_step_ppm != 0.0 && since_step > 0.0)
      cycles += std::fmod(config_.carrier_step_ppm * 1e-6 * kCarrierCyclesPerUnit * since_step, 1.0);
    double angle = 2.0 * kPi * cycles + config_.carrier_phase;
    sum *= Complex{std::cos(angle), std::sin(angle)};
  }
  return sum;
}

void Channel::set_path_chips(size_t path, size_t early_chips, double early_scale, size_t late_chips,
                             double late_scale) {
  if (path >= config_.paths.size()) refuse("no such path");
  if (!std::isfinite(early_scale) || !std::isfinite(late_scale)) refuse("a path's scales must be finite");
  Path& p = config_.paths[path];
  p.early_chips = early_chips;
  p.early_scale = early_scale;
  p.late_chips = late_chips;
  p.late_scale = late_scale;
}

void Channel::set_carrier_step(double step_ppm, double true_time) {
  if (!std::isfinite(step_ppm) || !std::isfinite(true_time)) refuse("carrier step must be finite");
  config_.carrier_step_ppm = step_ppm;
  config_.carrier_step_time = true_time;
}

Complex Channel::signal(int64_t k) const {
  if (!config_.send_frame) return {0.0, 0.0};
  return path_sum(k, 0, truth_.chips.size());
}

Complex Channel::signal_of(int64_t k, size_t chip_first, size_t chip_end) const {
  if (!config_.send_frame) return {0.0, 0.0};
  return path_sum(k, chip_first, chip_end);
}

Complex Channel::noise(int64_t k) const {
  if (noise_sigma_ == 0.0) return {0.0, 0.0};
  return noise_sigma_ * gaussian_pair(noise_key_, static_cast<uint64_t>(k));
}

double Channel::section_energy(size_t chip_first, size_t chip_end) const {
  if (chip_first >= chip_end) return 0.0;
  double earliest = config_.paths[0].delay;
  double latest = earliest;
  for (const Path& p : config_.paths) {
    earliest = std::min(earliest, p.delay);
    latest = std::max(latest, p.delay);
  }

  // Sum every sample of the extended ADC grid that a section pulse reaches
  double start = static_cast<double>(truth_.t_first) + kChipUnits * static_cast<double>(chip_first) +
                 config_.tau + earliest + kPulseStartUnits;
  double end = static_cast<double>(truth_.t_first) + kChipUnits * static_cast<double>(chip_end - 1) +
               config_.tau + latest + kPulseEndUnits;
  double period = kSampleUnits * (1.0 + eps_);
  double origin = static_cast<double>(config_.adc_start);
  int64_t k_first = static_cast<int64_t>(std::floor((start - origin) / period)) - 1;
  int64_t k_last = static_cast<int64_t>(std::ceil((end - origin) / period)) + 1;

  double energy = 0.0;
  for (int64_t k = k_first; k <= k_last; k++) energy += std::norm(path_sum(k, chip_first, chip_end));
  return energy;
}

double Channel::preamble_symbol_power() const {
  // Average one period of an endless preamble on the window's sample phase
  constexpr int64_t kPeriod = int64_t{al::kPreambleSymbolUnits};
  const std::vector<int8_t>& chips = truth_.chips;
  int64_t phase = ((config_.adc_start - truth_.t_first) % kSampleUnits + kSampleUnits) % kSampleUnits;
  double energy = 0.0;
  for (int k = 0; k < kSymbolSamples; k++) {
    Complex value{0.0, 0.0};
    for (size_t p = 0; p < config_.paths.size(); p++) {
      double shift = config_.tau + config_.paths[p].delay;
      double real = 0.0;
      for (int n = 0; n < al::kPreambleSymbolUnits / kChipUnits; n++) {
        if (chips[static_cast<size_t>(n)] == 0) continue;
        double lag = static_cast<double>(phase + int64_t{kSampleUnits} * k - int64_t{kChipUnits} * n) - shift;
        lag -= std::floor(lag / static_cast<double>(kPeriod)) * static_cast<double>(kPeriod);
        real += chips[static_cast<size_t>(n)] * pulse_units(config_.desc.shape, lag);
      }
      value += config_.paths[p].gain * real;
    }
    energy += std::norm(value);
  }
  return energy / kSymbolSamples;
}

void Channel::quantise(Complex x, int8_t& i, int8_t& q) {
  auto level = [this](double v) {
    double code = std::floor(truth_.gain * v + 0.5);
    if (code > kAdcMax) {
      stats_.clamped_high++;
      return static_cast<int8_t>(kAdcMax);
    }
    if (code < kAdcMin) {
      stats_.clamped_low++;
      return static_cast<int8_t>(kAdcMin);
    }
    return static_cast<int8_t>(code);
  };
  i = level(x.real());
  q = level(x.imag());
  stats_.samples++;
}

Word Channel::word(int64_t m) {
  Word w;
  w.time = word_time(m);
  for (int lane = 0; lane < kAdcLanes; lane++) {
    int64_t k = int64_t{kAdcLanes} * m + lane;
    quantise(sample(k), w.i[lane], w.q[lane]);
  }
  return w;
}

int64_t Channel::word_index(int64_t time) const {
  int64_t offset = time - config_.adc_start;
  return offset >= 0 ? offset / kWordUnits : -((-offset + kWordUnits - 1) / kWordUnits);
}

int64_t Channel::first_signal_word() const {
  double earliest = config_.paths[0].delay;
  for (const Path& p : config_.paths) earliest = std::min(earliest, p.delay);
  double start = static_cast<double>(truth_.t_first) + config_.tau + earliest + kPulseStartUnits;
  double k = std::floor((start - static_cast<double>(config_.adc_start)) / (kSampleUnits * (1.0 + eps_)));
  return static_cast<int64_t>(std::floor(k / kAdcLanes));
}

int64_t Channel::last_signal_word() const {
  double k = std::ceil((to_true(truth_.signal_end_rx) - static_cast<double>(config_.adc_start)) /
                       (kSampleUnits * (1.0 + eps_)));
  return static_cast<int64_t>(std::floor(k / kAdcLanes));
}

}  // namespace al_channel
