// Receiver top-level testbench harness

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../ahb/ahb_bfm.h"
#include "../common/case_log.h"
#include "al_uwb_rx_regs.h"
#include "rx_pollwatch.h"
#include "rx_sources.h"

class VerilatedContext;
class Val_uwb_rx;

namespace rxtb {

constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr int64_t kUnitsPerCycle = 80;
constexpr int64_t kWordUnits = 160;
constexpr int64_t kSampleUnits = 32;
constexpr int64_t kSymbolUnits = 32512;
constexpr int kLanes = 5;

using ahb::Beat;
using ahb::kBusy;
using ahb::kIdle;
using ahb::kNonSeq;
using ahb::kSeq;
using ahb::read_beat;
using ahb::write_beat;

// Level changes of an output or a driven input, by cycle
struct Edge {
  uint64_t cycle = 0;
  bool level = false;
};

// Difference of two 40-bit times, as a signed value
inline int64_t time_diff(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kTimeMask;
  return d >= (uint64_t{1} << 39) ? static_cast<int64_t>(d) - (int64_t{1} << 40) : static_cast<int64_t>(d);
}

inline uint64_t wrap(int64_t t) { return static_cast<uint64_t>(t) & kTimeMask; }

class Bench : public ahb::Master<Bench, Val_uwb_rx>, public runner::CaseLog<Bench> {
 public:
  Bench(VerilatedContext* context, uint64_t seed, const std::string& name, int64_t time_base);
  ~Bench();

  // Clock, reset and time. The bench keeps an unwrapped system time that advances by 80
  // a cycle, and i_time reads it one cycle late.
  void tick();
  void run_until(uint64_t cycle);
  void reset(int cycles);
  uint64_t cycle() const { return cycle_; }
  int64_t time_of(uint64_t cycle) const { return time_base_ + kUnitsPerCycle * static_cast<int64_t>(cycle); }
  int64_t now() const { return time_of(cycle_); }
  uint64_t cycle_at(double time) const;  // first cycle whose system time is at or after time
  int64_t word_grid(int64_t time) const;  // latest ADC word time at or before time
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }
  bool in_reset() const { return in_reset_; }
  uint64_t reset_end() const { return reset_end_; }

  // AHB-Lite outputs in the first cycle of the latest reset
  uint64_t reset_start() const { return reset_start_; }
  bool reset_start_ready() const { return reset_start_ready_; }
  bool reset_start_resp() const { return reset_start_resp_; }
  uint32_t reset_start_rdata() const { return reset_start_rdata_; }

  // ADC model: one word every second cycle from the source, always or only while o_rx_en
  // has been high for settle cycles
  void set_source(std::shared_ptr<Source> source) { source_ = std::move(source); }
  void set_adc_gated(bool gated, int settle) {
    adc_gated_ = gated;
    adc_settle_ = settle;
  }
  bool word_cycle(uint64_t cycle) const { return ((time_of(cycle) - adc_phase_) % kWordUnits) == 0; }
  int64_t adc_phase() const { return adc_phase_; }
  uint64_t words_presented() const { return words_; }

  // Transmitter enable, set now or at a later cycle
  void set_tx_en(bool level);
  void schedule_tx_en(uint64_t cycle, bool level);
  void allow_tx_en_hold(bool allow) { tx_en_hold_ = allow; }  // o_rx_en may stay high while a request is held

  // Observed outputs
  bool irq() const;
  bool rx_en() const;
  const std::vector<Edge>& rx_en_edges() const { return rx_en_edges_; }
  const std::vector<Edge>& irq_edges() const { return irq_edges_; }
  const std::vector<Edge>& tx_en_edges() const { return tx_en_edges_; }
  uint64_t rx_en_high_cycles() const { return rx_en_high_; }
  bool rx_en_since(uint64_t cycle, bool* level, uint64_t* at) const;  // first edge at or after cycle

  // Results
  std::mt19937_64& rng() { return rng_; }
  uint64_t random() { return rng_(); }
  PollWatch& poll_watch() { return poll_; }

 private:
  friend class ahb::Master<Bench, Val_uwb_rx>;

  void drive_inputs();
  void monitor();

  std::unique_ptr<Val_uwb_rx> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int64_t time_base_ = 0;
  uint64_t watchdog_ = 0;
  bool in_reset_ = false;
  uint64_t reset_end_ = 0;
  uint64_t reset_start_ = 0;
  bool reset_start_ready_ = false;
  bool reset_start_resp_ = false;
  uint32_t reset_start_rdata_ = 0;

  // ADC and transmitter enable
  std::shared_ptr<Source> source_;
  int64_t adc_phase_ = 0;
  bool adc_gated_ = false;
  int adc_settle_ = 0;
  uint64_t words_ = 0;
  bool tx_en_ = false;
  bool tx_en_hold_ = false;
  std::vector<Edge> tx_en_plan_;

  // Observations
  bool rx_en_now_ = false;
  bool irq_now_ = false;
  uint64_t rx_en_rise_ = 0;
  uint64_t rx_en_high_ = 0;
  std::vector<Edge> rx_en_edges_;
  std::vector<Edge> irq_edges_;
  std::vector<Edge> tx_en_edges_;
  PollWatch poll_;
};

}  // namespace rxtb

extern template class ahb::Master<rxtb::Bench, Val_uwb_rx>;
