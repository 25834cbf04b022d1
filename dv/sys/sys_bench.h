// Tag system testbench harness

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../ahb/ahb_bfm.h"
#include "../common/case_log.h"
#include "rx_sources.h"

class VerilatedContext;
class Val_sys_tb;

namespace sys {

constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr int64_t kWrap = int64_t{1} << 40;
constexpr int64_t kUnitsPerCycle = 80;
constexpr int64_t kWordUnits = 160;
constexpr int64_t kSymbolUnits = 32512;
constexpr int kLanes = 5;

// Both blocks on one bus, the receiver above the transmitter
constexpr uint32_t kTxBase = 0x0000;
constexpr uint32_t kRxBase = 0x1000;
constexpr uint32_t kAddressMask = 0x1FFF;

// Signed difference of two 40-bit times
inline int64_t time_diff(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kTimeMask;
  return d >= (uint64_t{1} << 39) ? static_cast<int64_t>(d) - kWrap : static_cast<int64_t>(d);
}

inline uint64_t wrap(int64_t t) { return static_cast<uint64_t>(t) & kTimeMask; }

using ahb::Beat;
using ahb::read_beat;
using ahb::write_beat;

struct Edge {
  uint64_t cycle = 0;
  bool level = false;
};

// Receiver's event, as the transmitter's i_poll_ inputs take it
struct PollEvent {
  uint64_t cycle = 0;
  bool match = false;
  uint64_t time = 0;
  int cfo = 0;
};

// Outputs whose level changes are kept
enum Pin : int { kTxEn = 0, kPaEn = 1, kLoEn = 2, kRxEn = 3, kTxIrq = 4, kRxIrq = 5, kPins = 6 };

// ADC input that switches from one source to the next at given bench times
class Timeline : public rxtb::Source {
 public:
  void add(int64_t from, std::shared_ptr<rxtb::Source> source) { parts_.push_back({from, std::move(source)}); }
  void word(int64_t time, rxtb::AdcWord& i, rxtb::AdcWord& q) override;

 private:
  std::vector<std::pair<int64_t, std::shared_ptr<rxtb::Source>>> parts_;
};

class SysBench : public ahb::Master<SysBench, Val_sys_tb>, public runner::CaseLog<SysBench> {
 public:
  SysBench(VerilatedContext* context, uint64_t seed, const std::string& name);
  ~SysBench();

  // Clock, reset and the bench's own count of the system time, unwrapped
  void tick();
  void run_until(uint64_t cycle);
  void reset(int cycles);
  uint64_t cycle() const { return cycle_; }
  int64_t time_of(uint64_t cycle) const;
  int64_t now() const { return time_of(cycle_); }
  uint64_t cycle_of_sample(int64_t sample) const;  // cycle whose lane bus carries an absolute sample
  int64_t word_grid(int64_t time) const;           // latest ADC word time at or before time
  void follow_time_load(uint64_t data_cycle, uint64_t value);
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }

  // ADC, one word every second cycle while o_rx_en is high
  void set_source(std::shared_ptr<rxtb::Source> source) { source_ = std::move(source); }
  uint64_t words() const { return words_; }

  // Observations, each kept from the end of the last reset
  uint64_t reset_end() const { return reset_end_; }       // first cycle after the last reset
  uint64_t reset_cycles() const { return reset_cycles_; }  // reset cycles checked so far
  bool pin(Pin p) const { return level_[p]; }
  const std::vector<Edge>& edges(Pin p) const { return edges_[p]; }
  const std::map<int64_t, int8_t>& lane_samples() const { return samples_; }  // nonzero, by absolute sample
  const std::vector<int64_t>& rmarkers() const { return rmarkers_; }         // absolute sample of each pulse
  const std::vector<PollEvent>& poll_events() const { return poll_events_; }

  // Results
  std::mt19937_64& rng() { return rng_; }

 private:
  friend class ahb::Master<SysBench, Val_sys_tb>;

  void drive_adc();
  void monitor();

  std::unique_ptr<Val_sys_tb> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;

  // Reset and time
  bool in_reset_ = false;
  bool reset_seen_ = false;
  uint64_t reset_end_ = 0;
  uint64_t reset_cycles_ = 0;
  uint64_t base_cycle_ = 0;
  int64_t base_time_ = 0;
  int64_t last_time_ = 0;
  bool last_time_valid_ = false;

  // ADC
  std::shared_ptr<rxtb::Source> source_;
  uint64_t words_ = 0;

  // Observations
  std::array<bool, kPins> level_{};
  std::array<std::vector<Edge>, kPins> edges_;
  std::map<int64_t, int8_t> samples_;
  std::vector<int64_t> rmarkers_;
  std::vector<PollEvent> poll_events_;
  bool tx_en_before_ = false;
};

}  // namespace sys

extern template class ahb::Master<sys::SysBench, Val_sys_tb>;
