// Top-level testbench harness

#include "bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <stdexcept>

#include "../cov/coverage_dump.h"
#include "Val_uwb_tx.h"
#include "verilated.h"

template class ahb::Master<Bench, Val_uwb_tx>;

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

namespace {

constexpr uint64_t kTimeMask = al::kTimeMask;

// Lane l of the DAC bus, packed or unpacked
int8_t lane_of(uint64_t bus, int l) { return static_cast<int8_t>((bus >> (8 * l)) & 0xFF); }
template <class Array>
int8_t lane_of(const Array& bus, int l) {
  return static_cast<int8_t>(bus[static_cast<size_t>(l)]);
}

const char* status_name(int status) {
  static const char* names[] = {"SENT", "LATE", "ABORTED", "FLUSHED", "UNDERRUN", "NO_POLL", "?6", "?7"};
  return names[status & 7];
}

}  // namespace

Bench::Bench(VerilatedContext* context, uint64_t seed, const std::string& name)
    : top_(new Val_uwb_tx(context, "top")), name_(name), rng_(seed) {
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_hsel = 0;
  top_->i_htrans = kIdle;
  top_->i_hready = 1;
  top_->i_poll_valid = 0;
  top_->i_poll_match = 0;
  top_->i_poll_time = 0;
  top_->i_poll_cfo = 0;
  top_->eval();

  // Reset, then clear both buffers, which reset leaves as they were
  reset(8);
  for (int buffer = 0; buffer < 2; buffer++) write_buffer(buffer, std::vector<uint8_t>(1024, 0));
}

Bench::~Bench() {
  al_coverage_dump(top_->contextp(), "top");
  top_->final();

  // The next bench builds its model at time 0
  top_->contextp()->time(0);
}

void Bench::fail(const char* format, ...) {
  failures_++;
  if (quiet_ && failures_ > 40) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  FAIL [%s] cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_), text);
  std::fflush(stdout);
}

// Clock and monitors

void Bench::tick() {
  if (watchdog_ != 0 && cycle_ >= watchdog_) {
    fail("watchdog expired");
    throw WatchdogExpired("watchdog");
  }

  top_->i_clk = 0;
  drive_poll();
  sample_bus();
  monitor();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;

  // Assertion messages from the design then carry the bench cycle
  top_->contextp()->time(cycle_);
}

void Bench::monitor() {
  bool rst = top_->i_rst_n == 0;
  if (rst) {
    // Check the AHB-Lite outputs from the first reset cycle and the others from the second
    bool bus_low = top_->o_hreadyout == 0 && top_->o_hresp == 0 && top_->o_hrdata == 0;
    if (!in_reset_) {
      in_reset_ = true;
      reset_start_ = cycle_;
      if (!bus_low)
        fail("AHB-Lite outputs in the first reset cycle: hreadyout %d, hresp %d, hrdata 0x%08x, expected all low",
             top_->o_hreadyout, top_->o_hresp, top_->o_hrdata);
    } else {
      bool quiet = bus_low && top_->o_irq == 0 && top_->o_rmarker == 0 && top_->o_rmarker_lane == 0 &&
                   top_->o_tx_en == 0 && top_->o_pa_en == 0 && top_->o_lo_en == 0 && top_->o_time == 0;
      for (int l = 0; l < 5; l++) quiet = quiet && lane_of(top_->o_dac_data, l) == 0;
      if (!quiet)
        fail("output not low in reset cycle %llu: hreadyout %d, hresp %d, irq %d, rmarker %d, rmarker_lane %d, "
             "enables %d%d%d, o_time 0x%010llx",
             static_cast<unsigned long long>(cycle_ - reset_start_), top_->o_hreadyout, top_->o_hresp, top_->o_irq,
             top_->o_rmarker, top_->o_rmarker_lane, top_->o_tx_en, top_->o_pa_en, top_->o_lo_en,
             static_cast<unsigned long long>(top_->o_time));
    }
    for (int e = 0; e < 3; e++) {
      if (enable_now_[e]) {
        enables_[e].push_back({cycle_, false});
        enable_now_[e] = false;
      }
    }
    return;
  }

  if (in_reset_) {
    in_reset_ = false;
    epoch_cycle_ = cycle_;
    epoch_time_ = 0;
    reset_release_ = cycle_;
    time_previous_ = 0;
  }

  // Check o_time against the system time of the previous cycle, 0 in the first cycle after reset
  uint64_t time_out = static_cast<uint64_t>(top_->o_time);
  if ((time_tracked_ || cycle_ <= reset_release_ + 1) && time_out != time_previous_)
    fail("o_time 0x%010llx, expected 0x%010llx, %llu cycles after reset", static_cast<unsigned long long>(time_out),
         static_cast<unsigned long long>(time_previous_), static_cast<unsigned long long>(cycle_ - reset_release_));
  time_previous_ = time_at(cycle_);

  // Lane bus, tagged by bench cycle and lane
  for (int l = 0; l < 5; l++) {
    int8_t v = lane_of(top_->o_dac_data, l);
    if (v != 0) seen_.push_back({static_cast<int64_t>(cycle_ * 5 + l), v});
  }
  if (top_->o_rmarker) {
    if (top_->o_rmarker_lane > 4) fail("o_rmarker_lane %d out of range", top_->o_rmarker_lane);
    rmarkers_.push_back(static_cast<int64_t>(cycle_ * 5 + top_->o_rmarker_lane));
  } else if (top_->o_rmarker_lane != 0) {
    fail("o_rmarker_lane %d without o_rmarker", top_->o_rmarker_lane);
  }

  // Enables, as transitions
  bool now[3] = {top_->o_tx_en != 0, top_->o_pa_en != 0, top_->o_lo_en != 0};
  for (int e = 0; e < 3; e++) {
    if (now[e] != enable_now_[e]) {
      enables_[e].push_back({cycle_, now[e]});
      enable_now_[e] = now[e];
    }
  }

  check_protocol();
}

// Window outcomes

void Bench::poll_at(uint64_t cycle, bool match, uint64_t time, int cfo) {
  if (cycle < cycle_) {
    fail("window outcome planned for cycle %llu, which has passed", static_cast<unsigned long long>(cycle));
    return;
  }
  PollEvent e;
  e.cycle = cycle;
  e.match = match;
  e.time = time & kTimeMask;
  e.cfo = cfo;
  auto at = std::upper_bound(polls_.begin(), polls_.end(), e,
                             [](const PollEvent& a, const PollEvent& b) { return a.cycle < b.cycle; });
  polls_.insert(at, e);
}

// Drive this cycle's outcome, or zeros (random values with noise on) while i_poll_valid is low
void Bench::drive_poll() {
  bool valid = !polls_.empty() && polls_.front().cycle == cycle_;
  if (valid) {
    PollEvent e = polls_.front();
    polls_.erase(polls_.begin());
    if (!polls_.empty() && polls_.front().cycle == cycle_) fail("two window outcomes planned for one cycle");
    top_->i_poll_valid = 1;
    top_->i_poll_match = e.match ? 1 : 0;
    top_->i_poll_time = e.time;
    top_->i_poll_cfo = static_cast<uint16_t>(e.cfo) & 0xFFF;
    poll_history_.push_back(e);
    return;
  }
  top_->i_poll_valid = 0;
  if (poll_noise_) {
    top_->i_poll_match = rng_() & 1;
    top_->i_poll_time = rng_() & kTimeMask;
    top_->i_poll_cfo = rng_() & 0xFFF;
  } else {
    top_->i_poll_match = 0;
    top_->i_poll_time = 0;
    top_->i_poll_cfo = 0;
  }
}

// The first outcome after a response's push, before any reset that followed it
bool Bench::latched_outcome(const Frame& f, PollEvent* event) const {
  for (const PollEvent& e : poll_history_) {
    if (e.cycle <= f.push_cycle) continue;
    if (poll_reset_cycle_ > f.push_cycle && e.cycle >= poll_reset_cycle_) return false;
    if (event) *event = e;
    return true;
  }
  return false;
}

void Bench::run_until(uint64_t target) {
  while (cycle_ < target) {
    uint64_t step = std::min<uint64_t>(target - cycle_, 256);
    idle(step);
    if (cycle_ + 100 < target) drain_records();
  }
}

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles));
  top_->i_rst_n = 1;
  reset_bookkeeping();
}

// Frames still without a record are cut by the reset, which also stops the slot timer
void Bench::reset_bookkeeping() {
  for (auto& f : frames_) {
    if (!f.have_record) f.expect = Expect::kCut;
  }
  bool extras = !extra_samples_.empty();
  for (const auto& list : extra_windows_) extras = extras || !list.empty();
  if ((!frames_.empty() || extras) && !cut_) {
    cut_ = true;
    cut_cycle_ = reset_start_;
  }
  if (frames_.empty()) {
    seq_next_ = 0;
  } else {
    seq_after_reset_ = 0;
    seq_reset_pending_ = true;
  }
  abort_seen_ = false;
  slot_on_ = false;
  queue_held_ = false;
  set_push_waits(0);
  poll_reset_cycle_ = reset_start_;
}

void Bench::reset_with_transfers(int cycles, std::vector<Beat>& beats) {
  Master::reset_with_transfers(cycles, beats);
  reset_bookkeeping();
}

// Reset over cycles start to start + cycles - 1, with the first address phase of beats presented in first_address
void Bench::reset_during(uint64_t start, int cycles, uint64_t first_address, std::vector<Beat>& beats) {
  if (cycle_ > start || cycle_ > first_address) {
    fail("reset planned for cycle %llu and transfers for cycle %llu, which have passed",
         static_cast<unsigned long long>(start), static_cast<unsigned long long>(first_address));
    return;
  }
  uint64_t end = start + static_cast<uint64_t>(cycles);
  plan_reset(start, static_cast<uint64_t>(cycles));
  idle(first_address - cycle_);
  transfer(beats);
  if (cycle_ <= end) idle(end + 1 - cycle_);
  reset_bookkeeping();
}

uint64_t Bench::time_at(uint64_t cycle) const {
  return (epoch_time_ + 80 * (cycle - epoch_cycle_)) & kTimeMask;
}

int64_t Bench::sample_g(uint64_t sample_index, uint64_t epoch_cycle, uint64_t epoch_time) const {
  uint64_t offset = (sample_index - (epoch_time >> 4)) & kSampleMask;
  return static_cast<int64_t>(epoch_cycle * 5 + offset);
}

// Registers and descriptors

void Bench::stage(const al::Desc& d) {
  bool ok = true;
  ok &= write(reg::kDTiming, static_cast<uint32_t>(d.timing));
  ok &= write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
  ok &= write(reg::kDTimeHi, static_cast<uint32_t>((d.sched_time >> 32) & 0xFF));
  ok &= write(reg::kDFrame, static_cast<uint32_t>(d.psdu_len) | (static_cast<uint32_t>(d.buffer) << 12) |
                                (d.auto_hdr ? 1u << 16 : 0));
  ok &= write(reg::kDPhy, static_cast<uint32_t>(d.sym_len) | (static_cast<uint32_t>(d.burst_mode) << 4) |
                              (static_cast<uint32_t>(d.code_index) << 8) | (static_cast<uint32_t>(d.sfd) << 16));
  ok &= write(reg::kDPreamble, static_cast<uint32_t>(d.preamble_len));
  ok &= write(reg::kDSlotOffset, d.slot_offset);
  ok &= write(reg::kDSts, static_cast<uint32_t>(d.sts_mode) | (static_cast<uint32_t>(d.sts_segments) << 4));
  for (uint32_t k = 0; k < 4; k++) ok &= write(reg::kDStsKey0 + 4 * k, d.sts_key[k]);
  for (uint32_t k = 0; k < 3; k++) ok &= write(reg::kDStsIv0 + 4 * k, d.sts_iv[k]);
  ok &= write(reg::kDShape, static_cast<uint32_t>(d.shape) | (static_cast<uint32_t>(d.gain) << 8));
  ok &= write(reg::kDAntd, d.antd);
  ok &= write(reg::kDTag, d.tag_id);
  ok &= write(reg::kDScrambler, d.scr_seed);
  for (int e = 0; e < 3; e++) {
    ok &= write(reg::kDTxEn + 4 * static_cast<uint32_t>(e),
                static_cast<uint32_t>(d.lead[e]) | (static_cast<uint32_t>(d.lag[e]) << 16));
  }
  ok &= write(reg::kDResponse, (d.resp_enable ? AL_D_RESPONSE_ENABLE : 0u) |
                                   (static_cast<uint32_t>(d.resp_offset) << AL_D_RESPONSE_OFFSET_SHIFT));
  if (!ok) fail("staging register write got ERROR");
}

bool Bench::push_raw(uint64_t* data_cycle) {
  bool ok = write(reg::kDescPush, 1);
  if (data_cycle) *data_cycle = last_beat().data_cycle;
  return ok;
}

int Bench::push(const al::Desc& d, bool expect_error) {
  stage(d);
  return push_staged(d, expect_error);
}

int Bench::push_staged(const al::Desc& d, bool expect_error) {
  bool idle_now = bench_idle();
  uint64_t data_cycle = 0;
  bool ok = push_raw(&data_cycle);
  if (ok == expect_error) {
    fail("DESC_PUSH expected %s, got %s", expect_error ? "ERROR" : "OKAY", ok ? "OKAY" : "ERROR");
  }
  if (!ok) return -1;

  Frame f;
  f.d = d;
  f.txbuf.assign(mirror_.begin() + 1024 * d.buffer, mirror_.begin() + 1024 * d.buffer + 1024);
  f.push_cycle = data_cycle;
  f.idle_armed = idle_now;
  f.epoch_cycle = epoch_cycle_;
  f.epoch_time = epoch_time_;
  f.order = static_cast<uint64_t>(frames_.size()) << 16;
  if (d.timing == al::kAtSlot && slot_on_) f.slot_run = slot_current_;
  frames_.push_back(f);
  return static_cast<int>(frames_.size()) - 1;
}

// Push as the first beat of a pipelined sequence
int Bench::push_staged_with(const al::Desc& d, std::vector<Beat>& beats) {
  bool idle_now = bench_idle();
  transfer(beats);
  if (beats.empty() || beats[0].error) {
    fail("DESC_PUSH got ERROR");
    return -1;
  }
  Frame f;
  f.d = d;
  f.txbuf.assign(mirror_.begin() + 1024 * d.buffer, mirror_.begin() + 1024 * d.buffer + 1024);
  f.push_cycle = beats[0].data_cycle;
  f.idle_armed = idle_now;
  f.epoch_cycle = epoch_cycle_;
  f.epoch_time = epoch_time_;
  f.order = static_cast<uint64_t>(frames_.size()) << 16;
  if (d.timing == al::kAtSlot && slot_on_) f.slot_run = slot_current_;
  frames_.push_back(f);
  return static_cast<int>(frames_.size()) - 1;
}

// Repetition k >= 1 of a repeated descriptor: an at-time frame at T_r(k) with no antenna delay
int Bench::add_repetition(int base, uint64_t t_r, Expect expect) {
  const Frame& first = frames_.at(static_cast<size_t>(base));
  uint64_t count = 0;
  for (const auto& f : frames_) count += f.repetition && f.order > first.order && f.order < first.order + 0x10000;
  Frame f = first;
  f.d.timing = al::kAtTime;
  f.d.sched_time = t_r & kTimeMask;
  f.d.antd = 0;
  f.repetition = true;
  f.idle_armed = false;
  f.expect = expect;
  f.have_record = false;
  f.record = Record();
  f.seq = -1;
  f.slot_run = -1;
  f.arm_lo = -1;
  f.arm_hi = -1;
  f.order = first.order + count + 1;
  frames_.push_back(f);
  return static_cast<int>(frames_.size()) - 1;
}

std::vector<size_t> Bench::arm_order() const {
  std::vector<size_t> order(frames_.size());
  for (size_t i = 0; i < order.size(); i++) order[i] = i;
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) { return frames_[a].order < frames_[b].order; });
  return order;
}

void Bench::note_abort(uint64_t cycle) {
  abort_cycle_ = cycle;
  abort_seen_ = true;
  abort_in_batch_ = true;
}

bool Bench::bench_idle() const {
  if (queue_held_) return false;
  if (abort_seen_ && cycle_ < abort_cycle_ + kAbortHold + 2) return false;
  for (const auto& f : frames_) {
    if (!f.have_record && f.expect != Expect::kCut && f.expect != Expect::kDropped) return false;
  }
  return true;
}

void Bench::load_time(uint64_t value, bool expect_taken) {
  value &= kTimeMask & ~uint64_t{0xF};
  bool ok = write(reg::kTimeLoadLo, static_cast<uint32_t>(value));
  ok &= write(reg::kTimeLoadHi, static_cast<uint32_t>(value >> 32));
  ok &= write(reg::kTimeLoad, 1);
  if (!ok) fail("time load write got ERROR");
  uint64_t data_cycle = last_beat().data_cycle;
  if (expect_taken) {
    epoch_cycle_ = data_cycle + 1;
    epoch_time_ = value;
  }

  // Read it back, sampled in the address or the data phase
  bool error = false;
  uint32_t lo = read(reg::kSystimeLo, &error);
  uint64_t read_cycle = last_beat().data_cycle;
  uint32_t hi = read(reg::kSystimeHi, &error);
  uint64_t seen = (static_cast<uint64_t>(hi & 0xFF) << 32) | lo;
  if (error || (seen != time_at(read_cycle) && seen != time_at(read_cycle - 1))) {
    fail("SYSTIME reads 0x%010llx, expected 0x%010llx", static_cast<unsigned long long>(seen),
         static_cast<unsigned long long>(time_at(read_cycle)));
  }
}

void Bench::write_buffer(int buffer, const std::vector<uint8_t>& bytes) {
  uint32_t base = buffer ? reg::kTxBuf1 : reg::kTxBuf0;
  std::vector<Beat> beats;
  for (size_t k = 0; k < bytes.size(); k += 4) {
    Beat b;
    b.trans = beats.empty() ? kNonSeq : kSeq;
    b.write = true;
    b.addr = base + static_cast<uint32_t>(k);
    for (size_t j = 0; j < 4; j++) {
      uint8_t v = k + j < bytes.size() ? bytes[k + j] : mirror_[1024 * static_cast<size_t>(buffer) + k + j];
      b.wdata |= static_cast<uint32_t>(v) << (8 * j);
    }
    beats.push_back(b);
  }
  transfer(beats);
  for (size_t i = 0; i < beats.size(); i++) {
    if (beats[i].error) {
      fail("buffer %d write at 0x%03x got ERROR", buffer, beats[i].addr);
      continue;
    }
    for (size_t j = 0; j < 4; j++) mirror_[1024 * static_cast<size_t>(buffer) + 4 * i + j] = (beats[i].wdata >> (8 * j)) & 0xFF;
  }
}

void Bench::abort(bool flush) {
  if (!write(reg::kCtrl, flush ? 3u : 1u)) fail("CTRL write got ERROR");
  abort_cycle_ = last_beat().data_cycle + 1;
  abort_seen_ = true;
  abort_in_batch_ = true;
}

void Bench::flush() {
  if (!write(reg::kCtrl, 2u)) fail("CTRL write got ERROR");
}

void Bench::assume_seq_next(int value) {
  if (seq_reset_pending_) seq_after_reset_ = value & 0xFF;
  else seq_next_ = value & 0xFF;
}

void Bench::set_seq_next(int value) {
  write(reg::kSeqNext, static_cast<uint32_t>(value & 0xFF));
  assume_seq_next(value);
}

uint32_t Bench::status() {
  bool error = false;
  uint32_t value = read(reg::kStatus, &error);
  if (error) fail("STATUS read got ERROR");

  // Enable bits follow the outputs, sampled in the address or the data phase
  uint64_t data_cycle = last_beat().data_cycle;
  for (int e = 0; e < 3; e++) {
    bool bit = (value >> (8 + e)) & 1;
    if (bit != enable_at(e, data_cycle) && bit != enable_at(e, data_cycle - 1))
      fail("STATUS enable bit %d is %d, output is %d", 8 + e, bit, enable_at(e, data_cycle));
  }
  return value;
}

void Bench::drain_records() {
  for (int guard = 0; guard < 16; guard++) {
    bool error = false;
    uint32_t st = read(reg::kRecStatus, &error);
    if (error) fail("REC_STATUS read got ERROR");
    if (!(st & 1)) return;
    Record r;
    r.status = static_cast<int>((st >> 1) & 7);
    r.buffer = static_cast<int>((st >> 4) & 1);
    r.seq = static_cast<int>((st >> 8) & 0xFF);
    uint32_t lo = read(reg::kRecTsLo);
    uint32_t hi = read(reg::kRecTsHi);
    r.ts = (static_cast<uint64_t>(hi & 0xFF) << 32) | lo;
    r.read_cycle = cycle_;
    write(reg::kRecPop, 1);
    records_.push_back(r);

    // Attach the record to the next frame of its kind
    bool flushed = r.status == al::kFlushed;
    for (size_t i : arm_order()) {
      Frame& f = frames_[i];
      if (f.have_record || f.expect == Expect::kCut || f.expect == Expect::kDropped) continue;
      if ((f.expect == Expect::kFlushed) != flushed) continue;
      f.have_record = true;
      f.record = r;
      break;
    }
  }
}

// Slot timer

uint64_t SlotRun::reach_cycle(uint64_t k) const {
  while (reach.size() <= k) {
    uint64_t distance = (al::slot_start(config, reach.size()) - enable_time) & kTimeMask;
    reach.push_back(enable_cycle + (distance + 79) / 80);
  }
  return reach[k];
}

uint64_t SlotRun::offered(uint64_t cycle) const {
  if (cycle < enable_cycle + kSlotStepLatency) return 0;
  uint64_t limit = cycle - kSlotStepLatency;
  while (reach.empty() || reach.back() <= limit) reach_cycle(reach.size());
  return static_cast<uint64_t>(std::upper_bound(reach.begin(), reach.end(), limit) - reach.begin());
}

uint32_t Bench::slot_ctrl_value(const al::SlotConfig& config) const {
  return reg::kSlotEnable | (config.jitter ? reg::kSlotJitter : 0u) | (static_cast<uint32_t>(config.jitter_width) << 8);
}

// Enable with S_0 this many units after the time in the enabling write's data phase
bool Bench::slot_enable(al::SlotConfig& config, int64_t ahead, bool expect_taken) {
  uint64_t planned = cycle_ + 11;
  config.start = (time_at(planned) + static_cast<uint64_t>(ahead)) & kTimeMask;
  bool taken = slot_enable_at(config, expect_taken);
  if (taken && last_beat().data_cycle != planned)
    fail("SLOT_CTRL data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(last_beat().data_cycle),
         static_cast<unsigned long long>(planned));
  return taken;
}

// Five configuration writes, then SLOT_CTRL
bool Bench::slot_enable_at(al::SlotConfig& config, bool expect_taken) {
  bool ok = write(reg::kSlotPeriod, config.period);
  ok &= write(reg::kSlotCorr, static_cast<uint32_t>(config.corr));
  ok &= write(reg::kSlotJitterSeed, config.jitter_seed);
  ok &= write(reg::kSlotStartLo, static_cast<uint32_t>(config.start));
  ok &= write(reg::kSlotStartHi, static_cast<uint32_t>(config.start >> 32) & 0xFF);
  if (!ok) fail("slot configuration write got ERROR");
  bool taken = write(reg::kSlotCtrl, slot_ctrl_value(config));
  if (taken != expect_taken)
    fail("slot timer enable with S_0 0x%010llx, period %u: expected %s, got %s",
         static_cast<unsigned long long>(config.start), config.period, expect_taken ? "OKAY" : "ERROR",
         taken ? "OKAY" : "ERROR");
  if (!taken) return false;
  SlotRun run;
  run.config = config;
  run.enable_cycle = last_beat().data_cycle;
  run.enable_time = time_at(run.enable_cycle);
  slot_runs_.push_back(run);
  slot_current_ = static_cast<int>(slot_runs_.size()) - 1;
  slot_on_ = true;
  return true;
}

bool Bench::slot_disable(bool expect_taken) {
  bool taken = write(reg::kSlotCtrl, 0);
  if (taken != expect_taken)
    fail("slot timer disable: expected %s, got %s", expect_taken ? "OKAY" : "ERROR", taken ? "OKAY" : "ERROR");
  if (taken) slot_on_ = false;
  return taken;
}

// SLOT_NEXT against the pair offered in the address or the data phase
void Bench::check_slot_next(const char* what) {
  bool error_lo = false;
  bool error_hi = false;
  uint32_t lo = read(reg::kSlotNextLo, &error_lo);
  uint64_t at = last_beat().data_cycle;
  uint32_t hi = read(reg::kSlotNextHi, &error_hi);
  if (error_lo || error_hi) fail("%s: SLOT_NEXT read got ERROR", what);
  if (!slot_on_) {
    if (lo != 0 || hi != 0) fail("%s: SLOT_NEXT reads 0x%08x 0x%08x with the timer off", what, hi, lo);
    return;
  }
  const SlotRun& run = slot_run();

  // What SLOT_NEXT reads before the timer offers its first pair is not specified, so 0 is taken too
  if (lo == 0 && hi == 0 && at < run.enable_cycle + kSlotReadyLatency) return;
  for (uint64_t cycle : {at, at - 1}) {
    uint64_t k = run.offered(cycle);
    uint64_t start = al::slot_start(run.config, k);
    if (lo == static_cast<uint32_t>(start) && (hi & 0xFF) == ((start >> 32) & 0xFF) && (hi >> 8) == (k & 0xFFFFFF)) return;
  }
  uint64_t k = run.offered(at);
  fail("%s: SLOT_NEXT reads start 0x%02x%08x index %u, expected S_%llu = 0x%010llx", what, hi & 0xFF, lo, hi >> 8,
       static_cast<unsigned long long>(k), static_cast<unsigned long long>(al::slot_start(run.config, k)));
}

void Bench::expect_samples(const std::vector<std::pair<int64_t, int8_t>>& samples) {
  for (const auto& s : samples)
    if (s.second != 0) extra_samples_.push_back(s);
}

void Bench::expect_window(int e, int64_t start, int64_t end) {
  extra_windows_[static_cast<size_t>(e)].push_back({start, end, start});
}

bool Bench::enable_at(int e, uint64_t cycle) const {
  const auto& list = enables_[static_cast<size_t>(e)];
  auto it = std::upper_bound(list.begin(), list.end(), std::make_pair(cycle, true),
                             [](const std::pair<uint64_t, bool>& a, const std::pair<uint64_t, bool>& b) {
                               return a.first < b.first;
                             });
  if (it == list.begin()) return enable_base_[static_cast<size_t>(e)];
  return std::prev(it)->second;
}

al::AfeState Bench::afe_state(uint64_t cycle) const {
  al::AfeState s;
  for (size_t e = 0; e < 3; e++) {
    const auto& list = enables_[e];
    auto it = std::upper_bound(list.begin(), list.end(), std::make_pair(cycle, true),
                               [](const std::pair<uint64_t, bool>& a, const std::pair<uint64_t, bool>& b) {
                                 return a.first < b.first;
                               });
    bool high = it == list.begin() ? enable_base_[e] : std::prev(it)->second;
    s.high[e] = high;
    if (!high) {
      s.high_cycles[e] = 0;
    } else if (it == list.begin()) {
      s.high_cycles[e] = 4095;
    } else {
      uint64_t count = cycle - std::prev(it)->first + 1;
      s.high_cycles[e] = static_cast<int>(std::min<uint64_t>(count, 4095));
    }
  }
  return s;
}

void Bench::wait_quiet(uint64_t limit) {
  uint64_t stop = cycle_ + limit;
  while (true) {
    idle(64);
    drain_records();
    bool all = true;
    for (const auto& f : frames_)
      all = all && (f.have_record || f.expect == Expect::kCut || f.expect == Expect::kDropped);
    bool lanes_quiet = seen_.empty() || seen_.back().first < static_cast<int64_t>((cycle_ - 40) * 5);
    bool enables_low = !enable_now_[0] && !enable_now_[1] && !enable_now_[2];
    if (all && lanes_quiet && enables_low) {
      uint32_t st = status();
      if (!(st & reg::kStatusBusy)) return;
    }
    if (cycle_ > stop) {
      fail("transmitter not quiet after %llu cycles (%zu records for %zu frames)",
           static_cast<unsigned long long>(limit), records_.size(), frames_.size());
      throw WatchdogExpired("transmitter never went quiet");
    }
  }
}

void Bench::dump_frame(int id, const std::string& path) {
  dump_id_ = id;
  dump_path_ = path;
}

// Scoreboard

namespace {

struct Placement {
  int64_t g_first = 0;
  int64_t c0 = 0;
  int64_t c31 = 0;
  uint64_t t_first = 0;
  std::vector<int8_t> samples;
  bool rmarker = false;
  int64_t g_rmarker = 0;
};

// The at-time frame with a given T_r, which is how a slot frame or a repetition is judged and placed
al::Desc timed_view(const al::Desc& d, uint64_t t_r) {
  al::Desc view = d;
  view.timing = al::kAtTime;
  view.sched_time = (t_r - d.antd) & kTimeMask;
  return view;
}

std::string hex_bytes(const uint8_t* bytes, size_t n) {
  std::string text;
  char digits[3];
  for (size_t k = 0; k < n; k++) {
    std::snprintf(digits, sizeof digits, "%02x", bytes[k]);
    text += digits;
  }
  return text;
}

}  // namespace

void Bench::check_batch() {
  uint64_t end = cut_ ? cut_cycle_ : cycle_;
  int before = failures_;
  std::vector<size_t> order = arm_order();

  // Records against arm order
  int seq = seq_next_;
  std::vector<int> armed;
  int flushed_frames = 0;
  int flushed_records = 0;
  for (const auto& r : records_) flushed_records += r.status == al::kFlushed;
  for (size_t i : order) {
    Frame& f = frames_[i];
    if (f.expect == Expect::kFlushed) {
      flushed_frames++;
      if (f.have_record && (f.record.seq != 0 || f.record.ts != 0 || f.record.buffer != f.d.buffer))
        fail("frame %zu FLUSHED record seq %d ts 0x%llx buffer %d, expected 0, 0, %d", i, f.record.seq,
             static_cast<unsigned long long>(f.record.ts), f.record.buffer, f.d.buffer);
      continue;
    }
    if ((f.expect == Expect::kCut || f.expect == Expect::kDropped) && !f.have_record) {
      f.seq = seq;
      seq = (seq + 1) & 0xFF;
      continue;
    }
    f.seq = seq;
    seq = (seq + 1) & 0xFF;
    armed.push_back(static_cast<int>(i));
    if (!f.have_record) {
      fail("frame %zu has no record", i);
      continue;
    }
    if (f.record.status == al::kFlushed) fail("frame %zu got FLUSHED but was armed", i);
    if (f.record.seq != f.seq) fail("frame %zu record sequence number %d, expected %d", i, f.record.seq, f.seq);
    if (f.record.buffer != f.d.buffer) fail("frame %zu record buffer %d, expected %d", i, f.record.buffer, f.d.buffer);
  }
  if (flushed_frames != flushed_records)
    fail("%d FLUSHED records for %d flushed descriptors", flushed_records, flushed_frames);
  if (records_.size() != armed.size() + static_cast<size_t>(flushed_frames))
    fail("%zu records for %zu armed and %d flushed frames", records_.size(), armed.size(), flushed_frames);

  // Expected samples, markers and enable windows
  std::vector<std::pair<int64_t, int8_t>> expected;
  std::vector<int64_t> expected_rm;
  std::array<std::vector<Window>, 3> windows;
  int64_t next_lo = -1;
  int64_t next_hi = -1;
  int64_t on_air_c31 = -1;
  int64_t late_wait = -1;
  bool blocked = false;
  for (size_t i : order) {
    Frame& f = frames_[i];
    if (f.expect == Expect::kFlushed || f.expect == Expect::kDropped) continue;
    bool cut = f.expect == Expect::kCut && !f.have_record;
    if (!f.have_record && !cut) continue;
    al::Desc d = f.d;
    int status = cut ? -1 : f.record.status;

    // A response takes the first outcome after its push; one cut before its outcome was never armed,
    // and neither was anything queued behind it
    bool response = f.d.timing == al::kResponse;
    bool cancelled = false;
    if (blocked) continue;
    if (response) {
      PollEvent outcome;
      if (!latched_outcome(f, &outcome)) {
        if (!cut) fail("response %zu has a %s record, but no window outcome followed its push", i, status_name(status));
        blocked = true;
        continue;
      }
      f.outcome_cycle = static_cast<int64_t>(outcome.cycle);
      f.triggered = outcome.match;
      f.poll.time = outcome.time;
      f.poll.cfo = outcome.cfo;
      if (f.triggered) d = al::placement_view(f.d, f.poll.time);
      else cancelled = true;
    }
    if (!cut && status == al::kNoPoll && !cancelled) fail("frame %zu got NO_POLL, but it is no cancelled response", i);
    if (!cut && cancelled && status != al::kNoPoll && status != al::kAborted)
      fail("cancelled response %zu got %s, expected NO_POLL", i, status_name(status));
    if (!cut && cancelled && f.record.ts != 0)
      fail("cancelled response %zu %s timestamp 0x%010llx, expected 0", i, status_name(status),
           static_cast<unsigned long long>(f.record.ts));
    bool immediate = d.timing == al::kImmediate;
    bool slot = d.timing == al::kAtSlot;
    bool at_time = d.timing == al::kAtTime;
    uint64_t span = al::frame_span_units(d);
    auto time_of = [&](int64_t c) { return (f.epoch_time + 80 * (static_cast<uint64_t>(c) - f.epoch_cycle)) & kTimeMask; };
    const SlotRun* run = slot && f.slot_run >= 0 ? &slot_runs_[static_cast<size_t>(f.slot_run)] : nullptr;

    // Decision cycle, exact on an idle transmitter, else bounded by the predecessor
    int64_t earliest = static_cast<int64_t>(f.push_cycle) + kArmLatency + kDecideLatency;
    if (response) earliest = std::max(earliest, f.outcome_cycle + kPollArmLatency + kDecideLatency);
    if (run) earliest = std::max(earliest, static_cast<int64_t>(run->enable_cycle) + kSlotReadyLatency + kDecideLatency);
    int64_t lo = std::max(earliest, next_lo);
    int64_t hi = std::max(earliest, next_hi);
    if (f.idle_armed) lo = hi = earliest;

    // A repetition waits while a LATE record is held behind a frame on the air
    if (f.repetition && late_wait >= 0) {
      lo = std::max(lo, late_wait + kDecideLatency);
      hi = std::max(hi, late_wait + kRecordLatency + 16 + kDecideLatency);
    }
    if (f.arm_lo >= 0) {
      lo = std::max(lo, f.arm_lo + kDecideLatency);
      hi = std::max({lo, hi, f.arm_hi + kDecideLatency});
    }
    int64_t c_dec = lo == hi ? lo : -1;

    // A slot frame takes the pair offered in its arm cycle
    if (slot) {
      if (!run) {
        fail("slot frame %zu was accepted with the slot timer off", i);
        continue;
      }
      struct Outcome {
        bool late;
        uint64_t t_r;
        uint64_t k;
      };
      std::vector<Outcome> outcomes;
      if (hi - lo < 400) {
        for (int64_t c = lo; c <= hi; c++) {
          uint64_t k = run->offered(static_cast<uint64_t>(c - kDecideLatency));
          al::AfeState s = afe_state(static_cast<uint64_t>(c));
          uint64_t t_a = al::t_r_slot(d, al::slot_start(run->config, k), al::slot_jitter(run->config, k));
          uint64_t t_b = al::t_r_slot(d, al::slot_start(run->config, k + 1), al::slot_jitter(run->config, k + 1));
          bool late_a = al::is_late(timed_view(d, t_a), time_of(c), s);
          bool late_b = al::is_late(timed_view(d, t_b), time_of(c), s);
          outcomes.push_back({late_a && late_b, late_a ? t_b : t_a, k});
        }
      }
      bool known = false;
      uint64_t t_r = 0;
      if (!cut && (status == al::kSent || status == al::kLate)) {
        bool match = outcomes.empty();
        for (const auto& o : outcomes) match = match || (o.late == (status == al::kLate) && o.t_r == f.record.ts);
        if (!match) {
          const Outcome& o = outcomes.front();
          fail("slot frame %zu %s with T_r 0x%010llx; the pair S_%llu, S_%llu offered at arm (decision cycles %lld to %lld) gives %s with T_r 0x%010llx",
               i, status_name(status), static_cast<unsigned long long>(f.record.ts), static_cast<unsigned long long>(o.k),
               static_cast<unsigned long long>(o.k + 1), static_cast<long long>(lo), static_cast<long long>(hi),
               o.late ? "LATE" : "SENT", static_cast<unsigned long long>(o.t_r));
        }
        known = true;
        t_r = f.record.ts;
      } else if (!cut && status == al::kAborted && f.record.ts != 0) {
        known = true;
        t_r = f.record.ts;
      } else if (cut && c_dec >= 0 && outcomes.size() == 1 && !outcomes[0].late) {
        known = true;
        t_r = outcomes[0].t_r;
      }
      if (known) {
        d = timed_view(d, t_r);
        at_time = true;
      }
    }
    uint64_t t_r_sched = al::t_r_at_time(d);
    uint64_t ts_want = response && !cancelled ? al::response_t_r(f.d, f.poll.time) : t_r_sched;

    al::AfeState dec_state;
    uint64_t t_dec = 0;
    if (c_dec >= 0) {
      dec_state = afe_state(static_cast<uint64_t>(c_dec));
      t_dec = time_of(c_dec);
    }

    // Status against the late rule and the test's expectation
    if (!cut) {
      if (status == al::kUnderrun) fail("frame %zu ended with UNDERRUN", i);
      if (at_time && f.record.ts != ts_want)
        fail("frame %zu %s timestamp 0x%010llx, expected T_r 0x%010llx", i, status_name(status),
             static_cast<unsigned long long>(f.record.ts), static_cast<unsigned long long>(ts_want));
      if (f.expect == Expect::kSent && status != al::kSent)
        fail("frame %zu expected SENT, got %s", i, status_name(status));
      if (f.expect == Expect::kLate && status != al::kLate)
        fail("frame %zu expected LATE, got %s", i, status_name(status));
      if (f.expect == Expect::kNoPoll && status != al::kNoPoll)
        fail("frame %zu expected NO_POLL, got %s", i, status_name(status));
      if (f.expect == Expect::kAborted && status != al::kAborted)
        fail("frame %zu expected ABORTED, got %s", i, status_name(status));
      if (f.expect == Expect::kEither && status != al::kSent && status != al::kLate)
        fail("frame %zu expected SENT or LATE, got %s", i, status_name(status));
      if (f.expect == Expect::kAny && status != al::kSent && status != al::kLate && status != al::kAborted)
        fail("frame %zu expected SENT, LATE or ABORTED, got %s", i, status_name(status));
      if (status == al::kAborted && !abort_in_batch_) fail("frame %zu ABORTED without an abort", i);
      if (immediate && status == al::kLate) fail("immediate frame %zu got LATE", i);
      bool after_abort = abort_seen_ && static_cast<uint64_t>(lo) + 40 >= abort_cycle_ &&
                         static_cast<uint64_t>(hi) <= abort_cycle_ + 40;
      if (at_time && !slot && (status == al::kSent || status == al::kLate) && !after_abort && hi - lo < 200) {
        // The model's verdict over every possible decision cycle
        int lates = 0;
        for (int64_t c = lo; c <= hi; c++) lates += al::is_late(d, time_of(c), afe_state(static_cast<uint64_t>(c)));
        int total = static_cast<int>(hi - lo + 1);
        if ((lates == total && status != al::kLate) || (lates == 0 && status != al::kSent)) {
          al::AfeState s = afe_state(static_cast<uint64_t>(lo));
          fail("frame %zu late rule: model says %s for decision cycles %lld to %lld (T_dec 0x%010llx, need %d), record says %s",
               i, lates ? "LATE" : "on time", static_cast<long long>(lo), static_cast<long long>(hi),
               static_cast<unsigned long long>(time_of(lo)), al::lead_need(d, s), status_name(status));
        }
      }
    }

    // Placement of the frame
    Placement p;
    bool placed = false;
    if (cut) {
      if (at_time && c_dec >= 0 && static_cast<uint64_t>(c_dec) < end && !al::is_late(d, t_dec, dec_state)) {
        p.t_first = al::t_first_from_t_r(d, t_r_sched);
        placed = true;
      } else if (at_time && c_dec < 0 && static_cast<uint64_t>(hi) < end && hi - lo < 400) {
        // Decided before the reset at some cycle of the bounds, on time at each of them
        bool on_time = true;
        for (int64_t c = lo; c <= hi; c++) on_time = on_time && !al::is_late(d, time_of(c), afe_state(static_cast<uint64_t>(c)));
        if (on_time) {
          p.t_first = al::t_first_from_t_r(d, t_r_sched);
          placed = true;
        }
      } else if (immediate && c_dec >= 0 && static_cast<uint64_t>(c_dec) < end) {
        p.t_first = al::t_first_immediate(d, t_dec, dec_state);
        placed = true;
      }
    } else if (status == al::kSent || (status == al::kAborted && (at_time || f.record.ts != 0))) {
      uint64_t t_r = at_time ? t_r_sched : f.record.ts;
      p.t_first = (t_r - span) & kTimeMask;
      placed = true;
      if (immediate) {
        // Immediate: on a cycle boundary, LEAD_FIXED plus the need after the decision cycle
        if (((p.t_first - f.epoch_time) & kTimeMask) % 80 != 0)
          fail("immediate frame %zu T_first 0x%010llx is not on a cycle boundary", i,
               static_cast<unsigned long long>(p.t_first));
        int64_t c0 = sample_g(p.t_first >> 4, f.epoch_cycle, f.epoch_time) / 5;
        if (c_dec >= 0) {
          uint64_t want = al::t_r_immediate(d, t_dec, dec_state);
          if (want != f.record.ts)
            fail("immediate frame %zu T_r 0x%010llx, expected 0x%010llx (T_dec 0x%010llx, need %d)", i,
                 static_cast<unsigned long long>(f.record.ts), static_cast<unsigned long long>(want),
                 static_cast<unsigned long long>(t_dec), al::lead_need(d, dec_state));
        } else {
          // Find the decision cycles in the bounds that give this T_first
          int64_t found_lo = -1;
          int64_t found_hi = -1;
          for (int64_t c = lo; c <= hi; c++) {
            al::AfeState s = afe_state(static_cast<uint64_t>(c));
            if (c + al::kLeadFixed + al::lead_need(d, s) == c0) {
              if (found_lo < 0) found_lo = c;
              found_hi = c;
            }
          }
          if (found_lo < 0) {
            fail("immediate frame %zu starts in cycle %lld, which no decision cycle from %lld to %lld gives", i,
                 static_cast<long long>(c0), static_cast<long long>(lo), static_cast<long long>(hi));
          } else {
            lo = found_lo;
            hi = found_hi;
            if (lo == hi) c_dec = lo;
          }
        }
      }
    }

    // Bounds for the next armed frame
    if (status == al::kLate || status == al::kNoPoll) {
      next_lo = lo + 1 + kDecideLatency;
      next_hi = hi + 12;
      late_wait = on_air_c31 > hi ? on_air_c31 : -1;
    } else if (status == al::kAborted) {
      next_lo = static_cast<int64_t>(abort_cycle_) + kAbortHold + kDecideLatency;
      next_hi = next_lo + 12;
    }

    if (placed) {
      std::vector<int8_t> chips = response ? al::frame_chips(f.d, f.txbuf.data(), static_cast<uint8_t>(f.seq), &f.poll)
                                           : al::frame_chips(d, f.txbuf.data(), static_cast<uint8_t>(f.seq));
      if (chips.empty()) {
        fail("frame %zu: the model refused its descriptor", i);
        continue;
      }
      p.g_first = sample_g(p.t_first >> 4, f.epoch_cycle, f.epoch_time);
      p.c0 = p.g_first / 5;
      p.c31 = (p.g_first + 4 * static_cast<int64_t>(chips.size() - 1) + 31) / 5;
      int64_t c_last = (p.g_first + 4 * static_cast<int64_t>(chips.size() - 1)) / 5;
      if (status == al::kSent || cut) {
        next_lo = c_last - 60;
        next_hi = c_last - 1;
        on_air_c31 = p.c31;
        late_wait = -1;
      }

      // An aborted frame emits only if its decision found it on time
      if (status == al::kAborted) {
        bool never = p.c0 < earliest + al::kLeadFixed;
        if (c_dec >= 0 && at_time && !slot && al::is_late(d, t_dec, dec_state)) never = true;
        if (never) continue;
      }
      size_t rm = al::rmarker_chip_index(d);

      // Chips cut by an abort
      if (status == al::kAborted) {
        int64_t limit = static_cast<int64_t>(abort_cycle_) + kPipe;
        for (size_t k = 0; k < chips.size(); k++) {
          if ((p.g_first + 4 * static_cast<int64_t>(k)) / 5 >= limit) chips[k] = 0;
        }
        p.rmarker = (p.g_first + 4 * static_cast<int64_t>(rm)) / 5 < limit;
      } else {
        p.rmarker = true;
      }
      p.samples = al::shape_frame(chips, static_cast<int>(p.t_first & 15), d.shape, d.gain);
      p.g_rmarker = p.g_first + 4 * static_cast<int64_t>(rm);
      for (size_t k = 0; k < p.samples.size(); k++) {
        int64_t g = p.g_first + static_cast<int64_t>(k);
        if (cut && g >= static_cast<int64_t>(end * 5)) break;
        if (p.samples[k] != 0) expected.push_back({g, p.samples[k]});
      }
      if (p.rmarker && (!cut || p.g_rmarker < static_cast<int64_t>(end * 5))) expected_rm.push_back(p.g_rmarker);

      // Enable windows; with the decision cycle unknown the rise may fall anywhere it allows
      for (int e = 0; e < 3; e++) {
        Window w;
        int64_t start = p.c0 - d.lead[static_cast<size_t>(e)];
        w.end = p.c31 + d.lag[static_cast<size_t>(e)];
        if (c_dec >= 0) {
          w.start = std::max(start, c_dec + 1);
          w.fuzzy_from = w.start;
        } else if (start > hi) {
          w.start = start;
          w.fuzzy_from = start;
        } else {
          w.start = hi + 1;
          w.fuzzy_from = std::max(start, lo + 1);
        }
        if (status == al::kAborted) {
          int64_t ca = static_cast<int64_t>(abort_cycle_);
          if (w.fuzzy_from > ca) continue;
          if (p.c31 >= ca) w.end = ca + kAbortTail + d.lag[static_cast<size_t>(e)];
          w.start = std::min(w.start, w.end + 1);
        }
        if (cut) w.end = std::min<int64_t>(w.end, static_cast<int64_t>(end) - 1);
        windows[static_cast<size_t>(e)].push_back(w);
      }

      // SQNR dump of the seen samples
      if (static_cast<int>(i) == dump_id_ && !dump_path_.empty()) {
        FILE* out = std::fopen(dump_path_.c_str(), "w");
        if (!out) {
          fail("cannot write %s", dump_path_.c_str());
        } else {
          std::fprintf(out, "# timing=%d\n# sched_time=%llu\n# psdu_len=%d\n# buffer=%d\n# auto_hdr=%d\n", d.timing,
                       static_cast<unsigned long long>(d.sched_time), d.psdu_len, d.buffer, d.auto_hdr ? 1 : 0);
          std::fprintf(out, "# tag_id=%u\n# sym_len=%d\n# burst_mode=%d\n# preamble_len=%d\n# code_index=%d\n", d.tag_id,
                       d.sym_len, d.burst_mode, d.preamble_len, d.code_index);
          std::fprintf(out, "# sfd=%u\n# antd=%u\n# scr_seed=%u\n# seq=%d\n", d.sfd, d.antd, d.scr_seed, f.seq);
          auto key = al::sts_key_bytes(d);
          auto iv = al::sts_iv_bytes(d);
          std::fprintf(out, "# sts_mode=%d\n# sts_segments=%d\n# sts_key=%s\n# sts_iv=%s\n", d.sts_mode, d.sts_segments,
                       hex_bytes(key.data(), key.size()).c_str(), hex_bytes(iv.data(), iv.size()).c_str());
          std::fprintf(out, "# txbuf=");
          for (int k = 0; k < std::max(0, d.psdu_len - 2 - (d.auto_hdr ? 3 : 0)); k++)
            std::fprintf(out, "%02x", f.txbuf[static_cast<size_t>(k)]);
          std::fprintf(out, "\n# t_first=%llu\n# phase=%d\n# shape=%d\n# gain=%d\n",
                       static_cast<unsigned long long>(p.t_first), static_cast<int>(p.t_first & 15), d.shape, d.gain);
          auto it = std::lower_bound(seen_.begin(), seen_.end(), std::make_pair(p.g_first, int8_t{-128}));
          uint64_t first_index = p.t_first >> 4;
          for (size_t k = 0; k < p.samples.size(); k++) {
            int64_t g = p.g_first + static_cast<int64_t>(k);
            while (it != seen_.end() && it->first < g) ++it;
            int value = (it != seen_.end() && it->first == g) ? it->second : 0;
            std::fprintf(out, "%llu %d\n", static_cast<unsigned long long>((first_index + k) & kSampleMask), value);
          }
          std::fclose(out);
          std::printf("  wrote %s (%zu samples)\n", dump_path_.c_str(), p.samples.size());
        }
      }
    }
  }

  // Output that belongs to no frame
  for (const auto& sample : extra_samples_)
    if (!cut_ || sample.first < static_cast<int64_t>(end * 5)) expected.push_back(sample);
  for (int e = 0; e < 3; e++) {
    for (Window w : extra_windows_[static_cast<size_t>(e)]) {
      if (cut_) w.end = std::min<int64_t>(w.end, static_cast<int64_t>(end) - 1);
      if (w.end >= w.start) windows[static_cast<size_t>(e)].push_back(w);
    }
  }

  // Lane bus, every sample of the batch
  std::sort(expected.begin(), expected.end());
  for (size_t k = 1; k < expected.size(); k++) {
    if (expected[k].first == expected[k - 1].first) {
      fail("two sources expected on sample slot %lld", static_cast<long long>(expected[k].first));
      break;
    }
  }
  int64_t g_lo = static_cast<int64_t>(batch_start_ * 5);
  int64_t g_hi = static_cast<int64_t>(cycle_ * 5);
  size_t a = 0;
  size_t b = 0;
  int mismatches = 0;
  while (a < expected.size() || b < seen_.size()) {
    int64_t ga = a < expected.size() ? expected[a].first : INT64_MAX;
    int64_t gb = b < seen_.size() ? seen_[b].first : INT64_MAX;
    int64_t g = std::min(ga, gb);
    int ev = ga == g ? expected[a].second : 0;
    int sv = gb == g ? seen_[b].second : 0;
    if (ga == g) a++;
    if (gb == g) b++;
    if (g < g_lo || g >= g_hi) continue;
    if (ev != sv) {
      if (mismatches < 8)
        fail("lane bus cycle %lld lane %lld: expected %d, seen %d", static_cast<long long>(g / 5),
             static_cast<long long>(g % 5), ev, sv);
      mismatches++;
    }
  }
  if (mismatches > 8) fail("%d sample mismatches in all", mismatches);

  // RMARKER
  std::sort(expected_rm.begin(), expected_rm.end());
  std::vector<int64_t> seen_rm;
  for (int64_t g : rmarkers_)
    if (g >= g_lo && g < g_hi) seen_rm.push_back(g);
  if (seen_rm != expected_rm) {
    std::string text;
    for (int64_t g : expected_rm) text += " e" + std::to_string(g / 5) + "." + std::to_string(g % 5);
    for (int64_t g : seen_rm) text += " s" + std::to_string(g / 5) + "." + std::to_string(g % 5);
    fail("RMARKER cycle.lane expected (e) and seen (s):%s", text.c_str());
  }

  // Enables, cycle by cycle
  static const char* names[3] = {"tx_en", "pa_en", "lo_en"};
  if (cycle_ > batch_start_) {
    size_t length = static_cast<size_t>(cycle_ - batch_start_);
    for (int e = 0; e < 3; e++) {
      std::vector<uint8_t> want(length, 0);
      std::vector<uint8_t> got(length, 0);
      for (size_t k = 0; k < length; k++) got[k] = enable_at(e, batch_start_ + k);
      auto clip = [&](int64_t c) {
        return static_cast<size_t>(std::clamp<int64_t>(c - static_cast<int64_t>(batch_start_), 0, static_cast<int64_t>(length)));
      };
      for (const Window& w : windows[static_cast<size_t>(e)]) {
        for (size_t k = clip(w.start); k < clip(w.end + 1); k++) want[k] = 1;
      }
      for (const Window& w : windows[static_cast<size_t>(e)]) {
        for (size_t k = clip(w.start); k > clip(w.fuzzy_from) && got[k - 1]; k--) want[k - 1] = 1;
      }
      int reported = 0;
      for (size_t k = 0; k < length; k++) {
        if (want[k] == got[k]) continue;
        size_t run = k;
        while (run < length && want[run] != got[run]) run++;
        if (reported++ < 4)
          fail("%s cycles %llu to %llu: expected %d, seen %d", names[e],
               static_cast<unsigned long long>(batch_start_ + k), static_cast<unsigned long long>(batch_start_ + run - 1),
               want[k], got[k]);
        k = run;
      }
    }
  }

  // Buffers free, and a host access succeeds
  if (!cut_) {
    uint32_t st = status();
    if (st & (reg::kStatusBuf0 | reg::kStatusBuf1)) fail("buffer still owned after every record (STATUS 0x%08x)", st);
    for (int buffer = 0; buffer < 2; buffer++) {
      bool error = false;
      uint32_t value = read((buffer ? reg::kTxBuf1 : reg::kTxBuf0), &error);
      uint32_t want = 0;
      for (int j = 0; j < 4; j++) want |= static_cast<uint32_t>(mirror_[1024 * static_cast<size_t>(buffer) + static_cast<size_t>(j)]) << (8 * j);
      if (error || value != want)
        fail("buffer %d word 0 reads 0x%08x%s, expected 0x%08x", buffer, value, error ? " with ERROR" : "", want);
    }
  }

  // Start the next batch
  size_t frames_count = frames_.size();
  size_t records_count = records_.size();
  size_t expected_count = expected.size();
  size_t seen_count = seen_.size();
  size_t rm_count = seen_rm.size();
  seq_next_ = seq_reset_pending_ ? seq_after_reset_ : seq;
  seq_reset_pending_ = false;
  frames_.clear();
  records_.clear();
  seen_.clear();
  rmarkers_.clear();
  for (int e = 0; e < 3; e++) {
    enable_base_[static_cast<size_t>(e)] = enable_now_[static_cast<size_t>(e)];
    enables_[static_cast<size_t>(e)].clear();
  }
  batch_start_ = cycle_;
  cut_ = false;
  abort_in_batch_ = false;
  dump_id_ = -1;
  dump_path_.clear();
  extra_samples_.clear();
  for (auto& list : extra_windows_) list.clear();
  poll_history_.clear();
  if (!quiet_)
    std::printf("  checked %zu frames, %zu records, %zu nonzero samples expected, %zu seen, %zu RMARKERs: %s\n", frames_count,
                records_count, expected_count, seen_count, rm_count, failures_ > before ? "FAILED" : "ok");
}

bool Bench::irq_out() const { return top_->o_irq != 0; }
