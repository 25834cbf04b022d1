// Receiver top-level testbench harness

#include "rx_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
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
    : top_(new Val_uwb_rx(context, "top")), name_(name), rng_(seed) {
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
  reset(8);
}

Bench::~Bench() {
  al_coverage_dump(top_->contextp(), "rx_top");
  top_->final();
  top_->contextp()->time(0);
}

void Bench::fail(const char* format, ...) {
  failures_++;
  if (failures_ > 60) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  FAIL [%s] cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
}

void Bench::note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  [%s] cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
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

  // The ready this slave sees is its own only while it owns the data phase
  if (dp_ours_) {
    top_->eval();
    hready_ = top_->o_hreadyout != 0;
  } else {
    hready_ = true;
  }
  top_->i_hready = hready_;
  top_->eval();
  sampled_rdata_ = top_->o_hrdata;
  sampled_resp_ = top_->o_hresp != 0;
  monitor();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  top_->contextp()->time(cycle_);
}

void Bench::monitor() {
  // Outputs are defined from the first clock edge of reset on
  bool defined = !(top_->i_rst_n == 0 && !in_reset_);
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

void Bench::check_protocol() {
  if (!dp_ours_) {
    error_first_ = false;
    return;
  }
  bool ready = top_->o_hreadyout != 0;
  bool resp = top_->o_hresp != 0;
  if (error_first_) {
    if (!(ready && resp)) fail("ERROR response: second cycle has hreadyout=%d hresp=%d", ready, resp);
    error_first_ = false;
    return;
  }
  if (resp && ready) fail("ERROR response without its first cycle");
  if (resp && !ready) error_first_ = true;
  if (!dp_active_ && (!ready || resp)) fail("IDLE or BUSY transfer not answered with zero-wait OKAY");
}

void Bench::idle(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    top_->i_hsel = 0;
    top_->i_htrans = kIdle;
    tick();
    if (hready_) {
      dp_ours_ = false;
      dp_active_ = false;
    }
  }
}

void Bench::run_until(uint64_t target) {
  if (cycle_ < target) idle(target - cycle_);
}

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles));
  top_->i_rst_n = 1;
}

void Bench::reset_with_transfers(int cycles, std::vector<Beat>& beats) {
  top_->i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles > 1 ? cycles - 1 : 0));
  release_after_accepts_ = 1;
  transfer(beats);
  if (release_after_accepts_ != -1) fail("address phase in the last reset cycle was not taken");
  release_after_accepts_ = -1;
  top_->i_rst_n = 1;
}

// Bus functional model

void Bench::transfer(std::vector<Beat>& beats) {
  size_t next = 0;
  stream([&](Beat& beat) {
    if (next >= beats.size()) return false;
    beat = beats[next++];
    return true;
  }, [&](const Beat& beat, size_t index) { beats[index] = beat; });
}

// Address phases come from next until it returns false; done gets each beat after its data phase
void Bench::stream(const std::function<bool(Beat&)>& next, const std::function<void(const Beat&, size_t)>& done) {
  Beat addr_beat;
  Beat data_beat;
  bool have_addr = next(addr_beat);
  bool have_data = false;
  size_t addr_index = 0;
  size_t data_index = 0;
  bool data_in_reset = false;
  while (have_addr || have_data) {
    if (have_addr) {
      top_->i_hsel = addr_beat.sel;
      top_->i_haddr = addr_beat.addr & 0xFFF;
      top_->i_htrans = addr_beat.trans;
      top_->i_hwrite = addr_beat.write;
      top_->i_hsize = addr_beat.size;
      top_->i_hburst = (addr_beat.trans == kSeq || addr_beat.trans == kBusy) ? 1 : 0;
      top_->i_hprot = 3;
    } else {
      top_->i_hsel = 0;
      top_->i_htrans = kIdle;
    }
    top_->i_hwdata = (have_data && data_beat.write) ? data_beat.wdata : static_cast<uint32_t>(rng_());

    if (top_->i_rst_n == 0 && have_data) data_in_reset = true;
    tick();
    uint32_t rdata = sampled_rdata_;
    bool resp = sampled_resp_;

    if (have_data && !hready_) data_beat.waits++;
    if (!hready_) continue;

    // Leave reset once the planned address phase has been taken
    if (release_after_accepts_ > 0 && have_addr && --release_after_accepts_ == 0) {
      top_->i_rst_n = 1;
      release_after_accepts_ = -1;
    }

    if (have_data) {
      Beat& b = data_beat;
      b.rdata = rdata;
      b.error = resp;
      b.data_cycle = resp ? cycle_ - 2 : cycle_ - 1;
      last_beat_ = b;

      // Wait states allowed by the port
      if (b.sel && !data_in_reset) {
        bool active = b.trans == kNonSeq || b.trans == kSeq;
        bool buffer = (b.addr & 0xFFF) >= 0x800;
        if (!active && (b.waits != 0 || b.error)) fail("IDLE or BUSY beat got waits or ERROR");
        if (active && b.error && b.waits != 1)
          fail("ERROR response to 0x%03x took %d low cycles, expected 1", b.addr, b.waits);
        if (active && !b.error && !buffer && b.waits != 0)
          fail("register access 0x%03x took %d wait states", b.addr, b.waits);
        if (active && !b.error && buffer && b.waits > 1) fail("buffer access took %d wait states", b.waits);
      }
      data_in_reset = false;
      done(b, data_index);
    }
    have_data = have_addr;
    if (have_addr) addr_beat.address_cycle = cycle_ - 1;
    data_beat = addr_beat;
    data_index = addr_index;
    if (have_addr) {
      dp_ours_ = addr_beat.sel;
      dp_active_ = addr_beat.trans == kNonSeq || addr_beat.trans == kSeq;
      addr_index++;
      addr_beat = Beat();
      have_addr = next(addr_beat);
    } else {
      dp_ours_ = false;
      dp_active_ = false;
    }
  }
}

bool Bench::write(uint32_t addr, uint32_t data, uint8_t size) {
  std::vector<Beat> beats(1);
  beats[0].addr = addr;
  beats[0].write = true;
  beats[0].size = size;
  beats[0].wdata = data;
  transfer(beats);
  return !beats[0].error;
}

uint32_t Bench::read(uint32_t addr, bool* error, uint8_t size) {
  std::vector<Beat> beats(1);
  beats[0].addr = addr;
  beats[0].size = size;
  transfer(beats);
  if (error) *error = beats[0].error;
  return beats[0].rdata;
}

void Bench::expect_write(uint32_t addr, uint32_t data, bool error, const char* what) {
  bool ok = write(addr, data);
  if (ok == error)
    fail("%s: write 0x%03x expected %s, got %s", what, addr, error ? "ERROR" : "OKAY", ok ? "OKAY" : "ERROR");
}

uint32_t Bench::expect_read(uint32_t addr, bool error, const char* what) {
  bool got_error = false;
  uint32_t value = read(addr, &got_error);
  if (got_error != error)
    fail("%s: read 0x%03x expected %s, got %s", what, addr, error ? "ERROR" : "OKAY", got_error ? "ERROR" : "OKAY");
  return value;
}

}  // namespace rxtb
