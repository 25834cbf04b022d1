// Beacon receiver channel model

#pragma once

#include <array>
#include <complex>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "al_model.h"

namespace al_channel {

using Complex = std::complex<double>;

// Time grid in units of 1/16 DAC sample
constexpr int kDacSampleUnits = 16;
constexpr int kChipUnits = 64;
constexpr int kSampleUnits = 32;
constexpr int kAdcLanes = 5;
constexpr int kWordUnits = kSampleUnits * kAdcLanes;
constexpr int kSymbolSamples = 1016;

// The 7987.2 MHz carrier turns a quarter cycle per unit
constexpr double kCarrierCyclesPerUnit = 0.25;

// Pulse support after the chip's tap 0, open at both ends
constexpr double kPulseStartUnits = 48.0;
constexpr double kPulseEndUnits = 432.0;
constexpr int kPulsePeakUnits = 240;

// ADC code range
constexpr int kAdcMin = -32;
constexpr int kAdcMax = 31;

// Unit-peak pulse at t DAC samples after tap 0 of a phase-0 chip
double pulse(int shape, double t);

// Pulse at u units after the chip's tap 0
inline double pulse_units(int shape, double u) { return pulse(shape, u / kDacSampleUnits); }

// Counter-based noise, a pure function of key and index
uint64_t splitmix64(uint64_t x);
Complex gaussian_pair(uint64_t key, uint64_t index);  // unit variance in each of I and Q

// One propagation path, delayed against the arrival delay tau. The chips before early_chips pass
// with early_scale times the gain, as when an obstruction of the path clears during the preamble,
// and the chips from late_chips on pass with late_scale times the gain, as when it fades.
struct Path {
  double delay = 0.0;  // units, at least 0
  Complex gain{1.0, 0.0};
  size_t early_chips = 0;
  double early_scale = 1.0;
  size_t late_chips = SIZE_MAX;
  double late_scale = 1.0;
};

struct Config {
  // Anchor's frame, placed by the at-time rule (T_r = D_TIME + D_ANTD), without STS
  al::Desc desc;
  uint8_t seq = 0;
  std::vector<uint8_t> txbuf;  // TX buffer from byte 0, zero beyond its end
  bool send_frame = true;      // false leaves noise alone, at the level and scale the frame would set

  // Propagation
  double tau = 0.0;              // arrival delay in units, fractional allowed
  std::vector<Path> paths{Path{}};
  double carrier_ppm = 0.0;      // df = carrier_ppm * 1e-6 * 7987.2 MHz
  double carrier_phase = 0.0;    // radians at the true time of the frame's first chip
  double clock_ppm = 0.0;        // receiver sample k at adc_start + 32 k (1 + clock_ppm * 1e-6) true time
  double carrier_step_ppm = 0.0; // added to carrier_ppm from carrier_step_time on, phase continuous
  double carrier_step_time = 0.0;  // true time

  // Noise and ADC
  bool noise = false;
  double ebn0_db = 10.0;         // per PSDU bit at the ADC input
  double adc_rms = 6.0;          // target rms of I and of Q over the preamble, in LSB
  int64_t adc_start = 0;         // time of sample 0, true time and receiver time alike
  uint64_t seed = 1;
};

// Five ADC samples, lane 0 earliest, tagged with the receiver time of lane 0
struct Word {
  int64_t time = 0;
  std::array<int8_t, kAdcLanes> i{};
  std::array<int8_t, kAdcLanes> q{};
};

// What was sent and how the channel was set, for the expected values of a test
struct Truth {
  std::vector<uint8_t> psdu;
  std::vector<int8_t> chips;
  size_t rmarker_chip = 0;
  size_t payload_first_chip = 0;
  size_t payload_chips = 0;
  int64_t t_first = 0;        // anchor time of tap 0 of the first chip (not wrapped)
  int64_t t_r = 0;            // anchor time of tap 0 of the RMARKER chip (not wrapped)
  double arrival = 0.0;       // T_r + tau + earliest path delay, true time
  double arrival_rx = 0.0;    // the same instant on the receiver's clock
  double last_chip_rx = 0.0;  // tap 0 of the last chip on the earliest path, receiver time
  double signal_end_rx = 0.0; // end of the last pulse on the latest path, receiver time
  double eb = 0.0;            // payload energy / (8 P), unit-peak pulse scale
  double n0 = 0.0;            // E|n_k|^2 at the same scale, 0 without noise
  double preamble_power = 0.0;  // mean |s_k|^2 over one preamble symbol period
  double gain = 0.0;          // ADC gain, LSB per unit of that scale
};

// ADC saturation, one count per clamped I or Q value
struct Stats {
  uint64_t samples = 0;
  uint64_t clamped_high = 0;
  uint64_t clamped_low = 0;
};

class Channel {
 public:
  // Throws std::invalid_argument for a configuration outside the model
  explicit Channel(const Config& config);

  const Config& config() const { return config_; }
  const Truth& truth() const { return truth_; }
  const Stats& stats() const { return stats_; }

  // Sample k of the ADC (k = 0 at adc_start) before quantisation
  double true_time(int64_t k) const;  // when the sample is taken
  int64_t rx_time(int64_t k) const { return config_.adc_start + int64_t{kSampleUnits} * k; }
  Complex signal(int64_t k) const;  // noise-free, unit-peak pulse scale
  Complex signal_of(int64_t k, size_t chip_first, size_t chip_end) const;  // chips in [first, end) only
  Complex noise(int64_t k) const;
  Complex sample(int64_t k) const { return signal(k) + noise(k); }
  void quantise(Complex x, int8_t& i, int8_t& q);  // counted in stats()

  // Word m holds samples 5m to 5m + 4, and word_index rounds a receiver time down to its word
  int64_t word_time(int64_t m) const { return rx_time(int64_t{kAdcLanes} * m); }
  int64_t word_index(int64_t time) const;
  Word word(int64_t m);
  int64_t first_signal_word() const;  // first word with a sample inside a pulse
  int64_t last_signal_word() const;   // last such word

  // Move a path's gating or the carrier step once the channel is built, so that a bench can place
  // them against what the receiver did. Only samples drawn afterwards see the change.
  void set_path_chips(size_t path, size_t early_chips, double early_scale, size_t late_chips, double late_scale);
  void set_carrier_step(double step_ppm, double true_time);

  // Convert between true time and the receiver's clock
  double to_rx(double true_time) const;
  double to_true(double rx_time) const;

 private:
  struct PathTable {
    double shift = 0.0;  // tau + path delay
    int64_t first = 0;   // integer offset of table entry 0
    std::vector<double> values;
  };

  Complex path_sum(int64_t k, size_t chip_first, size_t chip_end) const;
  double section_energy(size_t chip_first, size_t chip_end) const;
  double preamble_symbol_power() const;

  Config config_;
  Truth truth_;
  Stats stats_;
  double eps_ = 0.0;
  double noise_sigma_ = 0.0;
  uint64_t noise_key_ = 0;
  std::vector<PathTable> tables_;
};

}  // namespace al_channel
