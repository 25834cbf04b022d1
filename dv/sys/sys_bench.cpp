// Tag system testbench harness

#include "sys_bench.h"

#include <stdexcept>

#include "../cov/coverage_dump.h"
#include "Val_sys_tb.h"
#include "verilated.h"

namespace sys {

namespace {

int8_t dac_lane(uint64_t bus, int lane) { return static_cast<int8_t>((bus >> (8 * lane)) & 0xFF); }

void set_adc_lane(uint32_t& bus, int lane, int8_t value) {
  uint32_t mask = uint32_t{0x3F} << (6 * lane);
  bus = (bus & ~mask) | ((static_cast<uint32_t>(static_cast<uint8_t>(value)) & 0x3F) << (6 * lane));
}

}  // namespace

// ADC timeline

void Timeline::word(int64_t time, rxtb::AdcWord& i, rxtb::AdcWord& q) {
  rxtb::Source* source = nullptr;
  for (const auto& part : parts_) {
    if (part.first <= time) source = part.second.get();
  }
  if (!source) {
    i.fill(0);
    q.fill(0);
    return;
  }
  source->word(time, i, q);
}

// Construction

SysBench::SysBench(VerilatedContext* context, uint64_t seed, const std::string& name)
    : CaseLog(name), top_(new Val_sys_tb(context, "top")), rng_(seed) {
  set_address_mask(kAddressMask);
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_hsel = 0;
  top_->i_htrans = ahb::kIdle;
  top_->i_hready = 1;
  top_->i_adc_valid = 0;
  top_->eval();
  reset(8);
}

SysBench::~SysBench() {
  al_coverage_dump(top_->contextp(), "sys");
  top_->final();
  top_->contextp()->time(0);
}

// Time

int64_t SysBench::time_of(uint64_t cycle) const {
  if (cycle < base_cycle_) throw std::logic_error("time asked for a cycle before the last reset or load");
  return base_time_ + kUnitsPerCycle * static_cast<int64_t>(cycle - base_cycle_);
}

uint64_t SysBench::cycle_of_sample(int64_t sample) const {
  int64_t first = base_time_ >> 4;
  int64_t offset = sample - first;
  if (offset < 0) throw std::logic_error("sample before the last reset or load");
  return base_cycle_ + static_cast<uint64_t>(offset / kLanes);
}

int64_t SysBench::word_grid(int64_t time) const {
  int64_t floor = time >= 0 ? time / kWordUnits : -((-time + kWordUnits - 1) / kWordUnits);
  return floor * kWordUnits;
}

// A taken load makes the time read the value in the cycle after the load's data phase
void SysBench::follow_time_load(uint64_t data_cycle, uint64_t value) {
  if (cycle_ > data_cycle + 1)
    fail("time load followed too late (cycle %llu)", static_cast<unsigned long long>(data_cycle));
  base_cycle_ = data_cycle + 1;
  base_time_ = static_cast<int64_t>(value & ~uint64_t{15});
}

// Clock

void SysBench::drive_adc() {
  bool running = reset_seen_ && top_->i_rst_n && top_->o_rx_en;
  int64_t time = running ? time_of(cycle_) : 0;
  bool valid = running && source_ && (((time % kWordUnits) + kWordUnits) % kWordUnits) == 0;
  rxtb::AdcWord i{};
  rxtb::AdcWord q{};
  if (valid) {
    source_->word(time, i, q);
    words_++;
  } else {
    // Garbage on the lanes while no word is valid
    for (size_t lane = 0; lane < kLanes; lane++) {
      i[lane] = static_cast<int8_t>(static_cast<int>(rng_() % 64) - 32);
      q[lane] = static_cast<int8_t>(static_cast<int>(rng_() % 64) - 32);
    }
  }
  uint32_t bus_i = 0;
  uint32_t bus_q = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    set_adc_lane(bus_i, lane, i[static_cast<size_t>(lane)]);
    set_adc_lane(bus_q, lane, q[static_cast<size_t>(lane)]);
  }
  top_->i_adc_valid = valid;
  top_->i_adc_i = bus_i;
  top_->i_adc_q = bus_q;
}

void SysBench::tick() {
  if (watchdog_ != 0 && cycle_ >= watchdog_) {
    fail("watchdog expired");
    throw std::runtime_error("watchdog expired");
  }
  drive_adc();
  top_->i_clk = 0;
  sample_bus();
  monitor();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  top_->contextp()->time(cycle_);
}

void SysBench::run_until(uint64_t cycle) {
  if (cycle_ < cycle) idle(cycle - cycle_);
}

void SysBench::reset(int cycles) {
  top_->i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles));
  top_->i_rst_n = 1;
}

// Monitors

void SysBench::monitor() {
  bool levels[kPins] = {top_->o_tx_en != 0, top_->o_pa_en != 0, top_->o_lo_en != 0,
                        top_->o_rx_en != 0, top_->o_tx_irq != 0, top_->o_rx_irq != 0};

  // Both blocks hold their AHB-Lite outputs low from the first reset cycle, and every other output from the second
  if (top_->i_rst_n == 0) {
    if (top_->o_tx_hrdata != 0 || top_->o_tx_hreadyout != 0 || top_->o_tx_hresp != 0)
      fail("transmitter AHB-Lite output not low in reset (hrdata 0x%08x, hreadyout %d, hresp %d)", top_->o_tx_hrdata,
           top_->o_tx_hreadyout, top_->o_tx_hresp);
    if (top_->o_rx_hrdata != 0 || top_->o_rx_hreadyout != 0 || top_->o_rx_hresp != 0)
      fail("receiver AHB-Lite output not low in reset (hrdata 0x%08x, hreadyout %d, hresp %d)", top_->o_rx_hrdata,
           top_->o_rx_hreadyout, top_->o_rx_hresp);
    if (in_reset_) {
      bool quiet = top_->o_dac_data == 0 && top_->o_rmarker == 0 && top_->o_rmarker_lane == 0 && top_->o_time == 0;
      for (bool level : levels) quiet = quiet && !level;
      if (!quiet) fail("output not low in reset");
    }
    in_reset_ = true;
    last_time_valid_ = false;
    for (int p = 0; p < kPins; p++) {
      if (level_[p]) edges_[p].push_back({cycle_, false});
      level_[p] = false;
    }
    tx_en_before_ = false;
    reset_cycles_++;
    return;
  }

  // Restart the time count and the observations in the first cycle after reset
  if (in_reset_) {
    reset_seen_ = true;
    reset_end_ = cycle_;
    base_cycle_ = cycle_;
    base_time_ = 0;
    for (auto& edges : edges_) edges.clear();
    samples_.clear();
    rmarkers_.clear();
    poll_events_.clear();
  }
  in_reset_ = false;

  // o_time reads the system time of the previous cycle, and 0 in the first cycle after reset
  int64_t time = time_of(cycle_);
  uint64_t expect = last_time_valid_ ? wrap(last_time_) : 0;
  if (top_->o_time != expect)
    fail("o_time reads 0x%010llx, expected 0x%010llx", static_cast<unsigned long long>(top_->o_time),
         static_cast<unsigned long long>(expect));
  last_time_ = time;
  last_time_valid_ = true;

  // Lane bus by absolute sample
  int64_t first_sample = time >> 4;
  for (int lane = 0; lane < kLanes; lane++) {
    int8_t value = dac_lane(top_->o_dac_data, lane);
    if (value != 0) samples_[first_sample + lane] = value;
  }
  if (top_->o_rmarker) {
    if (top_->o_rmarker_lane >= kLanes) fail("o_rmarker_lane %d out of range", top_->o_rmarker_lane);
    rmarkers_.push_back(first_sample + top_->o_rmarker_lane);
  } else if (top_->o_rmarker_lane != 0) {
    fail("o_rmarker_lane %d without o_rmarker", top_->o_rmarker_lane);
  }

  // Receiver's events
  if (top_->o_poll_valid) {
    int cfo = static_cast<int>(top_->o_poll_cfo & 0xFFF);
    poll_events_.push_back({cycle_, top_->o_poll_match != 0, top_->o_poll_time, cfo >= 2048 ? cfo - 4096 : cfo});
  }

  // The transmitter has priority over reception
  if (levels[kRxEn] && tx_en_before_) fail("o_rx_en high in the cycle after tx_en");
  tx_en_before_ = levels[kTxEn];

  for (int p = 0; p < kPins; p++) {
    if (levels[p] != level_[p]) edges_[p].push_back({cycle_, levels[p]});
    level_[p] = levels[p];
  }
}

}  // namespace sys

template class ahb::Master<sys::SysBench, Val_sys_tb>;
