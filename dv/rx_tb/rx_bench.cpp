// Receiver top-level testbench harness

#include "rx_bench.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <type_traits>

#include "../cov/coverage_dump.h"
#include "Val_uwb_rx.h"
#include "verilated.h"

namespace rxtb {

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

namespace {

// Lane l of an ADC bus, packed or unpacked
template <class Bus>
void set_lane(Bus& bus, int lane, int8_t value) {
  if constexpr (std::is_integral_v<Bus>) {
    uint64_t field = static_cast<uint64_t>(static_cast<uint8_t>(value) & 0x3F) << (6 * lane);
    uint64_t mask = uint64_t{0x3F} << (6 * lane);
    bus = static_cast<Bus>((static_cast<uint64_t>(bus) & ~mask) | field);
  } else {
    bus[static_cast<size_t>(lane)] = static_cast<uint8_t>(value) & 0x3F;
  }
}

}  // namespace

Bench::Bench(VerilatedContext* context, uint64_t seed, const std::string& name, int64_t time_base)
    : CaseLog(name), top_(new Val_uwb_rx(context, "top")), rng_(seed) {
  // System time on its 16-unit grid, ADC words on the even or odd cycles as a bit of the base says
  time_base_ = time_base - (((time_base % 16) + 16) % 16);
  adc_phase_ = (((time_base_ % kWordUnits) + kWordUnits) % kWordUnits + ((time_base_ >> 20) & 1) * kUnitsPerCycle) %
               kWordUnits;
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_hsel = 0;
  top_->i_htrans = kIdle;
  top_->i_hready = 1;
  top_->i_tx_en = 0;
  top_->i_adc_valid = 0;
  top_->eval();
  poll_.set_report([this](const std::string& text) { fail("%s", text.c_str()); });
  reset(8);
}

Bench::~Bench() {
  al_coverage_dump(top_->contextp(), "rx_top");
  top_->final();
  top_->contextp()->time(0);
}

uint64_t Bench::cycle_at(double time) const {
  double c = std::ceil((time - static_cast<double>(time_base_)) / kUnitsPerCycle);
  return c < 0 ? 0 : static_cast<uint64_t>(c);
}

int64_t Bench::word_grid(int64_t time) const {
  int64_t offset = time - adc_phase_;
  int64_t floor = offset >= 0 ? offset / kWordUnits : -((-offset + kWordUnits - 1) / kWordUnits);
  return adc_phase_ + floor * kWordUnits;
}

// Clock and monitors

void Bench::set_tx_en(bool level) { schedule_tx_en(cycle_, level); }

void Bench::schedule_tx_en(uint64_t cycle, bool level) {
  tx_en_plan_.push_back({cycle, level});
  std::stable_sort(tx_en_plan_.begin(), tx_en_plan_.end(),
                   [](const Edge& a, const Edge& b) { return a.cycle < b.cycle; });
}

bool Bench::irq() const { return top_->o_irq != 0; }
bool Bench::rx_en() const { return top_->o_rx_en != 0; }

bool Bench::rx_en_since(uint64_t cycle, bool* level, uint64_t* at) const {
  for (const Edge& e : rx_en_edges_) {
    if (e.cycle >= cycle) {
      if (level) *level = e.level;
      if (at) *at = e.cycle;
      return true;
    }
  }
  return false;
}

void Bench::drive_inputs() {
  // Transmitter enable plan
  while (!tx_en_plan_.empty() && tx_en_plan_.front().cycle <= cycle_) {
    bool level = tx_en_plan_.front().level;
    tx_en_plan_.erase(tx_en_plan_.begin());
    if (level != tx_en_) tx_en_edges_.push_back({cycle_, level});
    tx_en_ = level;
  }
  top_->i_tx_en = tx_en_;

  // System time, one cycle late
  top_->i_time = wrap(time_of(cycle_) - kUnitsPerCycle);

  // ADC word, or noise on the lanes while no word is valid
  uint64_t rise = (top_->o_rx_en && !rx_en_now_) ? cycle_ : rx_en_rise_;
  bool running = !adc_gated_ || (top_->o_rx_en && cycle_ >= rise + static_cast<uint64_t>(adc_settle_));
  AdcWord i{};
  AdcWord q{};
  bool valid = running && word_cycle(cycle_) && source_;
  if (valid) {
    source_->word(time_of(cycle_), i, q);
    words_++;
  } else {
    for (int lane = 0; lane < kLanes; lane++) {
      i[static_cast<size_t>(lane)] = static_cast<int8_t>(static_cast<int>(rng_() % 64) - 32);
      q[static_cast<size_t>(lane)] = static_cast<int8_t>(static_cast<int>(rng_() % 64) - 32);
    }
  }
  top_->i_adc_valid = valid;
  for (int lane = 0; lane < kLanes; lane++) {
    set_lane(top_->i_adc_i, lane, i[static_cast<size_t>(lane)]);
    set_lane(top_->i_adc_q, lane, q[static_cast<size_t>(lane)]);
  }
}

void Bench::tick() {
  if (watchdog_ != 0 && cycle_ >= watchdog_) {
    fail("watchdog expired");
    throw WatchdogExpired("watchdog");
  }

  drive_inputs();
  top_->i_clk = 0;
  sample_bus();
  monitor();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  top_->contextp()->time(cycle_);
}

void Bench::monitor() {
  // Outputs are defined from the first clock edge of reset on
  bool defined = !(top_->i_rst_n == 0 && !in_reset_);
  poll_.step(cycle_, poll_pins(*top_, defined));
  bool rx_en = defined && top_->o_rx_en != 0;
  bool irq = defined && top_->o_irq != 0;
  if (rx_en != rx_en_now_) {
    rx_en_edges_.push_back({cycle_, rx_en});
    if (rx_en) rx_en_rise_ = cycle_;
    rx_en_now_ = rx_en;
  }
  if (irq != irq_now_) {
    irq_edges_.push_back({cycle_, irq});
    irq_now_ = irq;
  }
  if (rx_en) rx_en_high_++;

  if (top_->i_rst_n == 0) {
    if (!in_reset_) {
      in_reset_ = true;
      reset_start_ = cycle_;
      reset_start_ready_ = top_->o_hreadyout != 0;
      reset_start_resp_ = top_->o_hresp != 0;
      reset_start_rdata_ = top_->o_hrdata;
    } else if (top_->o_hreadyout || top_->o_hresp || top_->o_irq || top_->o_rx_en || top_->o_hrdata) {
      fail("output not low in reset");
    }
    return;
  }
  if (in_reset_) {
    in_reset_ = false;
    reset_end_ = cycle_;
  }

  // o_rx_en low from the cycle after the transmitter enable is seen high
  if (rx_en && !tx_en_hold_ && !tx_en_edges_.empty()) {
    const Edge& last = tx_en_edges_.back();
    bool high_before = last.level ? last.cycle < cycle_ : false;
    if (high_before) fail("o_rx_en high while i_tx_en has been high since cycle %llu",
                          static_cast<unsigned long long>(last.cycle));
  }

  check_protocol();
}

void Bench::run_until(uint64_t target) {
  if (cycle_ < target) idle(target - cycle_);
}

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles));
  top_->i_rst_n = 1;
}

}  // namespace rxtb

template class ahb::Master<rxtb::Bench, Val_uwb_rx>;
