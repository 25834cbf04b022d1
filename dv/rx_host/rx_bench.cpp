// Receiver host bench

#include "rx_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <stdexcept>

#include "../cov/coverage_dump.h"
#include "Val_rx_host_tb.h"
#include "verilated.h"

namespace rx {

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

namespace {

constexpr uint32_t kLaneMask = (uint32_t{1} << 30) - 1;
constexpr uint32_t kCfoMask = 0xFFF;

int64_t ceil_div(uint64_t value, uint64_t step) { return static_cast<int64_t>((value + step - 1) / step); }

// First cycle from `from` on whose system time is at or past `target`
int64_t first_reaching(const Bench& b, int64_t from, uint64_t target) {
  uint64_t ahead = (target - b.sys_time(static_cast<uint64_t>(from))) & kTimeMask;
  if (ahead >= kHalf || ahead == 0) return from;
  return from + ceil_div(ahead, kCycleUnits);
}

int8_t lane_value(uint32_t lanes, int l) {
  int v = static_cast<int>((lanes >> (6 * l)) & 0x3F);
  return static_cast<int8_t>(v >= 32 ? v - 64 : v);
}

}  // namespace

bool Record::operator==(const Record& o) const {
  return valid == o.valid && status == o.status && buffer == o.buffer && held == o.held && poll == o.poll &&
         psdu_len == o.psdu_len &&
         timestamp == o.timestamp && fp_index == o.fp_index && peak == o.peak && cfo == o.cfo &&
         corrections == o.corrections;
}

std::string Record::text() const {
  char buffer_text[200];
  std::snprintf(buffer_text, sizeof buffer_text,
                "valid %d %s buffer %d held %d poll %d len %u ts 0x%010" PRIx64 " fp %u peak %u cfo %d corr %u", valid,
                status_name(status), buffer, held, poll, psdu_len, timestamp, fp_index, peak, cfo, corrections);
  return buffer_text;
}

// Record FIFO and buffers

int RecordModel::free_buffer() const {
  for (int b = 0; b < 2; b++) {
    if (!owned[static_cast<size_t>(b)] && !held[static_cast<size_t>(b)]) return b;
  }
  return -1;
}

void RecordModel::write(const Record& r) {
  owned[static_cast<size_t>(r.buffer)] = false;
  if (static_cast<int>(fifo.size()) >= kDepth) {
    overflow = true;
    return;
  }
  fifo.push_back(r);
  if (r.held) held[static_cast<size_t>(r.buffer)] = true;
}

void RecordModel::pop() {
  if (fifo.empty()) return;
  if (fifo.front().held) held[static_cast<size_t>(fifo.front().buffer)] = false;
  fifo.pop_front();
}

void RecordModel::clear() {
  fifo.clear();
  owned = {};
  held = {};
  overflow = false;
}

// Construction

Bench::Bench(VerilatedContext* context, uint64_t seed) : top_(new Val_rx_host_tb(context, "top")), rng_(seed) {
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_hsel = 0;
  top_->i_htrans = ahb::kIdle;
  top_->i_hready = 1;
  top_->eval();
  reset(6);

  // Fill both buffers, which reset leaves as they were
  for (int b = 0; b < 2; b++) {
    for (uint32_t w = 0; w < 256; w++) {
      uint32_t value = rand32();
      write((b ? AL_RX_BUF_OFFSET(1) : AL_RX_BUF_OFFSET(0)) + 4 * w, value);
      mirror_[static_cast<size_t>(b)][w] = value;
    }
  }
}

Bench::~Bench() {
  al_coverage_dump(top_->contextp(), "rx_host");
  top_->final();
}

void Bench::fail(const char* format, ...) {
  failures_++;
  if (failures_ > 60) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  FAIL cycle %" PRIu64 ": %s\n", cycle_, text);
  std::fflush(stdout);
}

void Bench::note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("  %s\n", text);
  std::fflush(stdout);
}

void Bench::set_time_at(uint64_t cycle, uint64_t time) {
  set_time_origin((time - kCycleUnits * cycle) & kTimeMask);
}

void Bench::at(uint64_t cycle, std::function<void(Val_rx_host_tb&)> action) {
  if (cycle < cycle_) {
    fail("bench scheduled an action for past cycle %" PRIu64, cycle);
    return;
  }
  actions_.emplace(cycle, std::move(action));
}

bool Bench::tx_high(int64_t cycle) const {
  for (const auto& span : tx_) {
    if (cycle >= span.first && cycle < span.second) return true;
  }
  return false;
}

// Clock and monitors

void Bench::present_inputs() {
  Val_rx_host_tb& t = *top_;

  // System time of this cycle, seen one register stage late
  t.i_time = (sys_time(cycle_) - kCycleUnits) & kTimeMask;
  t.i_tx_en = tx_high(static_cast<int64_t>(cycle_));

  // One-cycle event inputs
  t.i_lock = 0;
  t.i_lost = 0;
  t.i_sfd = 0;
  t.i_phr = 0;
  t.i_phr_end = 0;
  t.i_air_end = 0;
  t.i_done = 0;
  t.i_done_poll = rand32() & 1;
  t.i_wr_en = 0;
  t.i_wr_data = rand32();
  auto range = actions_.equal_range(cycle_);
  for (auto it = range.first; it != range.second; ++it) it->second(t);
  actions_.erase(range.first, range.second);

  // ADC words every second cycle, random otherwise held; a parity change waits a cycle
  bool spaced = words_.empty() || words_.back().cycle + 1 < cycle_;
  if (static_cast<int>(cycle_ & 1) == adc_parity_ && spaced) {
    AdcWord w{cycle_, rand32() & kLaneMask, rand32() & kLaneMask};
    t.i_adc_valid = 1;
    t.i_adc_i = w.lanes_i;
    t.i_adc_q = w.lanes_q;
    words_.push_back(w);
  } else {
    t.i_adc_valid = 0;
    t.i_adc_i = rand32() & kLaneMask;
    t.i_adc_q = rand32() & kLaneMask;
  }
}

void Bench::tick() {
  if (watchdog_ != 0 && cycle_ >= watchdog_) {
    fail("watchdog expired");
    throw WatchdogExpired("watchdog");
  }

  present_inputs();
  top_->i_clk = 0;
  sample_bus();
  monitor();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  top_->contextp()->time(static_cast<uint64_t>(cycle_));
}

void Bench::monitor() {
  Val_rx_host_tb& t = *top_;
  rx_en_hist_.push_back(t.o_rx_en);
  phase_hist_.push_back(t.o_phase);
  irq_hist_.push_back(t.o_irq);
  abort_hist_.push_back(t.o_unit_abort);

  // Event port: one entry per valid cycle, also in the first cycle of a reset after traffic, every output 0 in the
  // others. Cycle 0 shows the power-up state.
  bool watch_events = !in_reset_ && cycle_ > 0;
  if (t.o_poll_valid && watch_events) {
    PollEvent e;
    e.cycle = cycle_;
    e.match = t.o_poll_match != 0;
    e.time = t.o_poll_time;
    e.cfo = static_cast<int32_t>((t.o_poll_cfo & kCfoMask) ^ 0x800) - 0x800;
    events_.push_back(e);
    events_seen_++;
  } else if (watch_events && (t.o_poll_match != 0 || t.o_poll_time != 0 || t.o_poll_cfo != 0)) {
    fail("event port not 0 outside o_poll_valid: match %d time 0x%010" PRIx64 " cfo 0x%03x", t.o_poll_match,
         static_cast<uint64_t>(t.o_poll_time), t.o_poll_cfo);
  }

  if (t.i_rst_n == 0) {
    // Every output low from the second reset cycle, the bus outputs from the first
    if (t.o_hreadyout != 0 || t.o_hresp != 0 || t.o_hrdata != 0) fail("bus output not low in reset");
    if (in_reset_ && (t.o_rx_en != 0 || t.o_irq != 0)) fail("output not low in reset");
    if (in_reset_ && (t.o_poll_valid != 0 || t.o_poll_match != 0 || t.o_poll_time != 0 || t.o_poll_cfo != 0))
      fail("event port not low in reset");
    in_reset_ = true;
    return;
  }
  in_reset_ = false;

  if (t.o_word_valid) {
    OutWord w;
    w.cycle = cycle_;
    w.index = t.o_word_index;
    w.lanes_i = t.o_word_i;
    w.lanes_q = t.o_word_q;
    w.origin = t.o_origin_time;
    outputs_.push_back(w);
  }
  check_protocol();
}

void Bench::run_until(uint64_t target) {
  if (target < cycle_) fail("bench asked to run back to cycle %" PRIu64 " (%s)", target, phase_name(phase_at(static_cast<int64_t>(cycle_) - 1)));
  while (cycle_ < target) idle(1);
}

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles));
  top_->i_rst_n = 1;
  model_.clear();
  actions_.clear();
  tx_.clear();
}

void Bench::reset_with_transfers(int cycles, std::vector<Beat>& beats) {
  model_.clear();
  actions_.clear();
  tx_.clear();
  Master::reset_with_transfers(cycles, beats);
}

bool Bench::rx_en_at(int64_t cycle) const { return rx_en_hist_.at(static_cast<size_t>(cycle)) != 0; }
int Bench::phase_at(int64_t cycle) const { return phase_hist_.at(static_cast<size_t>(cycle)); }
bool Bench::irq_at(int64_t cycle) const { return irq_hist_.at(static_cast<size_t>(cycle)) != 0; }
bool Bench::abort_at(int64_t cycle) const { return abort_hist_.at(static_cast<size_t>(cycle)) != 0; }

void Bench::expect_rx_en(int64_t from, int64_t to, bool level, const char* what) {
  for (int64_t c = from; c < to; c++) {
    if (rx_en_at(c) != level) {
      fail("%s: o_rx_en is %d in cycle %" PRId64 ", expected %d for cycles %" PRId64 " to %" PRId64, what, !level, c,
           level, from, to - 1);
      return;
    }
  }
}

// Windows

void Bench::configure(const Config& cfg) {
  bool ok = true;
  ok &= write(AL_RX_W_OPEN_LO_OFFSET, static_cast<uint32_t>(cfg.open));
  ok &= write(AL_RX_W_OPEN_HI_OFFSET, static_cast<uint32_t>((cfg.open >> 32) & 0xFF));
  ok &= write(AL_RX_W_TIMEOUT_OFFSET, cfg.timeout);
  ok &= write(AL_RX_W_PHY_OFFSET, cfg.phy());
  ok &= write(AL_RX_W_SCRAMBLER_OFFSET, cfg.scrambler);
  ok &= write(AL_RX_W_ANTD_OFFSET, cfg.antd);
  ok &= write(AL_RX_W_ACQ_OFFSET, cfg.acq());
  ok &= write(AL_RX_W_CIR_OFFSET, cfg.cir());
  ok &= write(AL_RX_W_LEAD_OFFSET, cfg.lead);
  ok &= write(AL_RX_W_POLL_OFFSET, cfg.poll());
  ok &= write(AL_RX_W_POLL_VALUE_OFFSET, cfg.poll_value);
  ok &= write(AL_RX_W_POLL_MASK_OFFSET, cfg.poll_mask);
  if (!ok) fail("configuration write got ERROR");
}

// The window's rise, T_open and timeout cycles from the specification's rules
void Bench::predict_start(Window& w) const {
  int64_t first = static_cast<int64_t>(w.c_d) + kStartLatency;
  uint64_t lead_units = kCycleUnits * w.cfg.lead;
  w.t_open = w.at ? (w.cfg.open & kTimeMask) : ((sys_time(static_cast<uint64_t>(first)) + lead_units) & kTimeMask);
  w.c_rise = first_reaching(*this, first, (w.t_open - lead_units) & kTimeMask);
  w.c_open = first_reaching(*this, w.c_rise, w.t_open);
  w.c_timeout = first_reaching(*this, w.c_rise + 1, (w.t_open + w.cfg.timeout) & kTimeMask);
}

Window Bench::start(const Config& cfg, bool at) {
  Window w;
  w.cfg = cfg;
  w.at = at;
  w.buffer = model_.free_buffer();
  bool ok = write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | (at ? AL_RX_CTRL_AT_TIME : 0));
  w.c_d = last_beat().data_cycle;
  if (!ok) fail("RX_START got ERROR");
  if (w.buffer < 0) fail("bench started a window with no free buffer");
  model_.take(w.buffer);
  predict_start(w);
  return w;
}

bool Bench::start_refused(uint32_t expect_error_bit, const char* what) {
  write(AL_RX_ERROR_OFFSET, kErrAll);
  bool ok = write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START);
  uint32_t error = read(AL_RX_ERROR_OFFSET);
  bool good = !ok && error == expect_error_bit;
  if (!good) fail("%s: start %s with ERROR 0x%02x, expected ERROR response and 0x%02x", what, ok ? "taken" : "refused",
                  error, expect_error_bit);
  write(AL_RX_ERROR_OFFSET, kErrAll);
  return good;
}

// The window's course from the specification, cycle by cycle from the rise decision
Outcome Bench::predict(Window& w, const Plan& p) const {
  Outcome o;
  auto is = [](int64_t event, int64_t c) { return event >= 0 && event == c; };
  int64_t pending_from = static_cast<int64_t>(w.c_d) + 2;
  o.phases.push_back({pending_from, kPending});
  Record& r = o.record;
  r.valid = true;
  r.buffer = w.buffer;

  // Stop or transmitter before the rise
  int64_t decision = w.c_rise - 1;
  if (p.stop >= pending_from && p.stop <= decision) {
    o.c_end = p.stop;
    o.status = kAborted;
  } else if (tx_high(decision)) {
    o.c_end = decision;
    o.status = kBlocked;
  }

  // SFD limit, the front word that holds window sample 1016 (d + N + 1040)
  int64_t limit_cycle = -1;
  if (p.lock >= 0) {
    if (w.first_word < 0) find_first_word(w, w.c_rise, w.c_rise + 100000);
    int64_t limit = kSymbolSamples * (static_cast<int64_t>(p.detect) + w.cfg.acq_symbols + kSfdLimit);
    limit_cycle = word_out_cycle(w, (limit - 4 + kLanes - 1) / kLanes);
  }

  int64_t lock_at = -1;
  int64_t sfd_at = -1;
  int64_t air_at = -1;
  bool tx_held = false;
  int last_phase = kPending;
  for (int64_t c = w.c_rise; o.c_end < 0; c++) {
    int ph;
    if (air_at >= 0 && c > air_at) {
      ph = kDecode;
    } else if (sfd_at >= 0 && c > sfd_at) {
      ph = kData;
    } else if (lock_at >= 0 && c > lock_at) {
      ph = kSfd;
    } else {
      ph = c >= w.c_open ? kSearch : kLead;
    }
    if (ph != last_phase) {
      o.phases.push_back({c, ph});
      last_phase = ph;
    }
    if (c - w.c_rise > 50000000) break;

    // Results taken in their phase, also in the ending cycle
    if (ph == kSfd && is(p.sfd, c)) {
      r.timestamp = (p.arrival - w.cfg.antd) & kTimeMask;
      r.fp_index = p.fp_index;
      r.peak = p.peak;
      r.cfo = p.cfo;
    }
    if (ph == kData && is(p.phr, c) && p.phr_ok) r.psdu_len = p.psdu_len;
    if ((ph == kData || ph == kDecode) && is(p.done, c)) r.corrections = p.corrections;

    // Own outcome first, then the stop, then the transmitter
    int status = -1;
    if (ph == kLead || ph == kSearch) {
      bool lock = ph == kSearch && is(p.lock, c);
      if (c + 1 == w.c_timeout && !lock) status = kTimeout;
    } else if (ph == kSfd) {
      if (!is(p.sfd, c) && (c == limit_cycle || is(p.lost, c))) status = kSfdTimeout;
    } else if (ph == kData) {
      if (is(p.phr, c) && !p.phr_ok) {
        status = kPhrError;
      } else if (is(p.done, c)) {
        status = p.crc_ok ? kOk : kCrcError;
      }
    } else if (is(p.done, c)) {
      status = p.crc_ok ? kOk : kCrcError;
    }
    if (status < 0 && is(p.stop, c)) status = kAborted;

    // A frame without payload leaves the air with its PHR, and a transmitter request after the
    // PHR's last chip waits for the PHR
    if (status < 0 && ph == kData) {
      bool phr_now = is(p.phr, c) && p.phr_ok;
      bool empty = p.psdu_len == 0;
      bool passed = p.phr_end >= 0 && c >= p.phr_end;
      bool decided = p.phr >= 0 && p.phr < c;
      if (is(p.air_end, c) || (phr_now && empty)) {
        air_at = c;
        continue;
      }
      if (phr_now && !empty && (tx_held || tx_high(c))) {
        status = kBlocked;
      } else if (tx_high(c) && passed && !decided && !is(p.phr, c)) {
        tx_held = true;
      } else if (tx_high(c)) {
        status = kBlocked;
      }
    }
    if (status < 0 && ph != kDecode && ph != kData && tx_high(c)) status = kBlocked;
    if (status >= 0) {
      o.c_end = c;
      o.status = status;
      break;
    }
    if (ph == kSearch && is(p.lock, c)) lock_at = c;
    if (ph == kSfd && is(p.sfd, c)) sfd_at = c;
  }

  bool rose = !(o.c_end <= decision);
  o.c_rise = rose ? w.c_rise : -1;
  o.c_fall = rose ? (air_at >= 0 ? air_at + 1 : o.c_end + 1) : -1;
  o.phases.push_back({o.c_end + 1, kIdle});
  r.status = o.status;
  r.held = o.status == kOk || o.status == kCrcError;
  r.poll = o.status == kOk && p.poll;
  return o;
}

void Bench::play(const Window& w, const Plan& p) {
  int buffer = w.buffer;
  if (p.lock >= 0) {
    uint32_t detect = p.detect;
    at(static_cast<uint64_t>(p.lock), [detect](Val_rx_host_tb& t) {
      t.i_lock = 1;
      t.i_lock_detect_symbol = detect;
    });
  }
  if (p.lost >= 0) at(static_cast<uint64_t>(p.lost), [](Val_rx_host_tb& t) { t.i_lost = 1; });
  if (p.sfd >= 0) {
    Plan q = p;
    at(static_cast<uint64_t>(p.sfd), [q](Val_rx_host_tb& t) {
      t.i_sfd = 1;
      t.i_sfd_arrival = q.arrival & kTimeMask;
      t.i_sfd_fp_index = q.fp_index & 0x7F;
      t.i_sfd_peak = q.peak & 0xFFFF;
      t.i_sfd_cfo = static_cast<uint32_t>(q.cfo) & kCfoMask;
    });
  }
  if (p.phr >= 0) {
    bool ok = p.phr_ok;
    uint32_t len = p.psdu_len;
    at(static_cast<uint64_t>(p.phr), [ok, len](Val_rx_host_tb& t) {
      t.i_phr = 1;
      t.i_phr_ok = ok;
      t.i_phr_psdu_len = len;
    });
  }
  if (p.phr_end >= 0) at(static_cast<uint64_t>(p.phr_end), [](Val_rx_host_tb& t) { t.i_phr_end = 1; });
  if (p.air_end >= 0) at(static_cast<uint64_t>(p.air_end), [](Val_rx_host_tb& t) { t.i_air_end = 1; });
  if (p.done >= 0) {
    bool ok = p.crc_ok;
    uint32_t corrections = p.corrections;
    bool poll = p.poll;
    at(static_cast<uint64_t>(p.done), [ok, corrections, poll](Val_rx_host_tb& t) {
      t.i_done = 1;
      t.i_done_crc_ok = ok;
      t.i_done_corrections = corrections;
      t.i_done_poll = poll;
    });
  }
  for (const auto& write_at : p.writes) {
    int addr = write_at.second.first;
    uint32_t value = write_at.second.second;
    at(static_cast<uint64_t>(write_at.first), [this, buffer, addr, value](Val_rx_host_tb& t) {
      t.i_wr_en = 1;
      t.i_wr_buffer = buffer;
      t.i_wr_addr = addr;
      t.i_wr_data = value;
      mirror_[static_cast<size_t>(buffer)][static_cast<size_t>(addr)] = value;
    });
  }
  tx_ = p.tx;
}

// Apply a stop in a given cycle, its data phase one cycle earlier
void Bench::stop_at(int64_t applied_cycle) {
  run_until(static_cast<uint64_t>(applied_cycle - 2));
  bool ok = write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP);
  if (!ok) fail("RX_STOP got ERROR");
  if (static_cast<int64_t>(last_beat().data_cycle) + 1 != applied_cycle)
    fail("bench could not place the stop in cycle %" PRId64, applied_cycle);
}

// Run the window to its end and check its outputs and timing
Outcome Bench::finish(Window& w, const Plan& p, const char* what, bool check_front_words) {
  Outcome o = predict(w, p);

  // Units are told to stop, so nothing they would have reported later reaches the control
  actions_.erase(actions_.upper_bound(static_cast<uint64_t>(o.c_end)), actions_.end());
  run_until(std::max(cycle_, static_cast<uint64_t>(o.c_end + kEndLatency + 2)));

  // o_rx_en exact to the cycle
  int64_t from = static_cast<int64_t>(w.c_d);
  if (o.c_rise < 0) {
    expect_rx_en(from, o.c_end + 3, false, what);
  } else {
    expect_rx_en(from, o.c_rise, false, what);
    expect_rx_en(o.c_rise, o.c_fall, true, what);
    expect_rx_en(o.c_fall, o.c_end + 3, false, what);
  }

  // Phases and the abort to the units
  for (size_t k = 0; k < o.phases.size(); k++) {
    int64_t begin = o.phases[k].first;
    int64_t stop = k + 1 < o.phases.size() ? o.phases[k + 1].first : o.c_end + 3;
    for (int64_t c = begin; c < stop; c++) {
      if (phase_at(c) != o.phases[k].second) {
        fail("%s: phase %s in cycle %" PRId64 ", expected %s", what, phase_name(phase_at(c)), c,
             phase_name(o.phases[k].second));
        break;
      }
    }
  }
  for (int64_t c = from + 1; c < o.c_end + 3; c++) {
    if (abort_at(c) != (c == o.c_end + 1)) {
      fail("%s: unit abort %d in cycle %" PRId64 ", the window ends in cycle %" PRId64, what, abort_at(c), c, o.c_end);
      break;
    }
  }
  if (check_front_words) check_front(w, o, what);
  check_event(o, what);
  model_.write(o.record);
  tx_.clear();
  return o;
}

Record Bench::read_head() {
  Record r;
  uint32_t status = read(AL_RX_REC_STATUS_OFFSET);
  uint32_t ts_lo = read(AL_RX_REC_TS_LO_OFFSET);
  uint32_t ts_hi = read(AL_RX_REC_TS_HI_OFFSET);
  uint32_t path = read(AL_RX_REC_PATH_OFFSET);
  uint32_t cfo = read(AL_RX_REC_CFO_OFFSET);
  r.valid = (status & 1) != 0;
  r.status = static_cast<int>((status >> 1) & 7);
  r.buffer = static_cast<int>((status >> 4) & 1);
  r.held = ((status >> 5) & 1) != 0;
  r.poll = (status & AL_RX_REC_POLL) != 0;
  r.psdu_len = (status >> 16) & 0x3FF;
  r.timestamp = (uint64_t{ts_hi} << 32) | ts_lo;
  r.fp_index = path & 0x7F;
  r.peak = path >> 16;
  r.cfo = static_cast<int32_t>((cfo & kCfoMask) ^ 0x800) - 0x800;
  r.corrections = (cfo >> 16) & 0xFF;
  if ((status & ~0x03FF007Fu) != 0 || (ts_hi & ~0xFFu) != 0 || (path & 0x0000FF80u) != 0 ||
      (cfo & 0xFF00F000u) != 0) {
    fail("record registers have reserved bits set");
  }
  if (!r.valid && (status | ts_lo | ts_hi | path | cfo) != 0) fail("empty record registers do not read 0");
  return r;
}

void Bench::check_head(const char* what) {
  Record got = read_head();
  Record want;
  if (!model_.fifo.empty()) want = model_.fifo.front();
  if (!(got == want)) fail("%s: head record\n      got  %s\n      want %s", what, got.text().c_str(), want.text().c_str());
  uint32_t count = read(AL_RX_REC_COUNT_OFFSET);
  if (count != model_.fifo.size()) fail("%s: REC_COUNT %u, expected %zu", what, count, model_.fifo.size());
  uint32_t status = read(AL_RX_STATUS_OFFSET);
  uint32_t owned = (status >> 4) & 3;
  uint32_t held = (status >> 6) & 3;
  uint32_t want_owned = (model_.owned[0] ? 1u : 0u) | (model_.owned[1] ? 2u : 0u);
  uint32_t want_held = (model_.held[0] ? 1u : 0u) | (model_.held[1] ? 2u : 0u);
  if (owned != want_owned || held != want_held)
    fail("%s: STATUS owned %u held %u, expected %u and %u", what, owned, held, want_owned, want_held);
}

void Bench::pop(const char* what) {
  check_head(what);
  if (!write(AL_RX_REC_POP_OFFSET, 0)) fail("%s: REC_POP got ERROR", what);
  model_.pop();
}

void Bench::clear_errors() {
  write(AL_RX_ERROR_OFFSET, kErrAll);
  write(AL_RX_IRQ_STATUS_OFFSET, 3);
  model_.overflow = false;
}

// Front grid

const Bench::AdcWord* Bench::word_at(int64_t cycle) const {
  auto it = std::lower_bound(words_.begin(), words_.end(), cycle,
                             [](const AdcWord& w, int64_t c) { return static_cast<int64_t>(w.cycle) < c; });
  if (it == words_.end() || static_cast<int64_t>(it->cycle) != cycle) return nullptr;
  return &*it;
}

// The first ADC word taken while o_rx_en is high that holds a sample at or after T_open
bool Bench::find_first_word(Window& w, int64_t rise, int64_t fall) const {
  for (int64_t c = rise; c < fall; c++) {
    if (static_cast<int>(c & 1) != adc_parity_) continue;
    for (int l = 0; l < kLanes; l++) {
      uint64_t t = (sys_time(static_cast<uint64_t>(c)) + kSampleUnits * static_cast<uint64_t>(l)) & kTimeMask;
      if (reached(t, w.t_open)) {
        w.first_word = c;
        w.start_lane = l;
        w.origin = t;
        return true;
      }
    }
  }
  return false;
}

// Cycle in which window word j leaves the front, three cycles after the ADC word holding sample 5j + 4
int64_t Bench::word_out_cycle(const Window& w, int64_t word) const {
  if (w.first_word < 0) return -1;
  int64_t holder = (w.start_lane + 5 * word + 4) / kLanes;
  return w.first_word + 2 * holder + kFrontLatency;
}

void Bench::check_front(Window& w, const Outcome& o, const char* what) {
  int64_t abort_cycle = o.c_end + 1;
  if (o.c_rise < 0) {
    while (!outputs_.empty() && static_cast<int64_t>(outputs_.front().cycle) <= abort_cycle) {
      fail("%s: front word at cycle %" PRIu64 " in a window that never sampled", what, outputs_.front().cycle);
      outputs_.pop_front();
    }
    drop_outputs_before(static_cast<uint64_t>(abort_cycle));
    return;
  }
  w.first_word = -1;
  find_first_word(w, o.c_rise, o.c_fall);

  // Expected words while the ADC word holding each one's last sample was taken
  std::vector<OutWord> want;
  if (w.first_word >= 0) {
    start_lanes_seen_[static_cast<size_t>(w.start_lane)]++;
    parities_seen_[static_cast<size_t>(adc_parity_)]++;
    for (int64_t j = 0;; j++) {
      int64_t holder_cycle = w.first_word + 2 * ((w.start_lane + 5 * j + 4) / kLanes);
      int64_t out_cycle = holder_cycle + kFrontLatency;
      if (holder_cycle >= o.c_fall || out_cycle > abort_cycle) break;
      OutWord ow;
      ow.cycle = static_cast<uint64_t>(out_cycle);
      ow.index = static_cast<uint32_t>(5 * j);
      ow.origin = w.origin;
      for (int k = 0; k < kLanes; k++) {
        int64_t position = w.start_lane + 5 * j + k;
        const AdcWord* src = word_at(w.first_word + 2 * (position / kLanes));
        if (!src) {
          fail("%s: bench lost the ADC word of window sample %" PRId64, what, 5 * j + k);
          return;
        }
        int lane = static_cast<int>(position % kLanes);
        ow.lanes_i |= static_cast<uint32_t>((src->lanes_i >> (6 * lane)) & 0x3F) << (6 * k);
        ow.lanes_q |= static_cast<uint32_t>((src->lanes_q >> (6 * lane)) & 0x3F) << (6 * k);
      }
      want.push_back(ow);
    }
  }

  // Compare with the words seen up to the abort
  size_t k = 0;
  int reported = 0;
  while (!outputs_.empty() && static_cast<int64_t>(outputs_.front().cycle) <= abort_cycle) {
    const OutWord& got = outputs_.front();
    if (k >= want.size()) {
      if (reported++ < 3) fail("%s: extra front word index %u at cycle %" PRIu64, what, got.index, got.cycle);
    } else {
      const OutWord& exp = want[k];
      if (got.cycle != exp.cycle || got.index != exp.index || got.lanes_i != exp.lanes_i ||
          got.lanes_q != exp.lanes_q || got.origin != exp.origin) {
        if (reported++ < 3) {
          fail("%s: front word %zu at cycle %" PRIu64 " index %u origin 0x%010" PRIx64
               " (lane 0 sample %d), expected cycle %" PRIu64 " index %u origin 0x%010" PRIx64 " (sample %d)",
               what, k, got.cycle, got.index, got.origin, lane_value(got.lanes_i, 0), exp.cycle, exp.index,
               exp.origin, lane_value(exp.lanes_i, 0));
        }
      }
    }
    k++;
    outputs_.pop_front();
  }
  if (k < want.size()) fail("%s: %zu front words, expected %zu", what, k, want.size());

  // Words before this window are no longer needed
  while (!words_.empty() && static_cast<int64_t>(words_.front().cycle) < abort_cycle - 8) words_.pop_front();
}

void Bench::drop_outputs_before(uint64_t cycle) {
  while (!outputs_.empty() && outputs_.front().cycle <= cycle) outputs_.pop_front();
  while (!words_.empty() && words_.front().cycle + 8 < cycle) words_.pop_front();
}

// The window's event in the cycle its record is written, with that record's values, whatever the FIFO does
void Bench::check_event(const Outcome& o, const char* what) {
  uint64_t want_cycle = static_cast<uint64_t>(o.c_end + 1);
  bool found = false;
  while (!events_.empty() && events_.front().cycle <= want_cycle) {
    const PollEvent& e = events_.front();
    if (e.cycle != want_cycle) {
      fail("%s: o_poll_valid in cycle %" PRIu64 ", the record is written in cycle %" PRIu64, what, e.cycle, want_cycle);
    } else {
      found = true;
      const Record& r = o.record;
      if (e.match != r.poll || e.time != r.timestamp || e.cfo != r.cfo)
        fail("%s: event match %d time 0x%010" PRIx64 " cfo %d, record poll %d ts 0x%010" PRIx64 " cfo %d", what,
             e.match, e.time, e.cfo, r.poll, r.timestamp, r.cfo);
    }
    events_.pop_front();
  }
  if (!found) fail("%s: no o_poll_valid in the record write cycle %" PRIu64, what, want_cycle);
}

bool Bench::outputs_left(const char* what) {
  if (!events_.empty()) {
    fail("%s: %zu events outside every window, first at cycle %" PRIu64, what, events_.size(), events_.front().cycle);
    events_.clear();
  }
  if (outputs_.empty()) return false;
  fail("%s: %zu front words outside every window, first at cycle %" PRIu64, what, outputs_.size(),
       outputs_.front().cycle);
  outputs_.clear();
  return true;
}

}  // namespace rx

template class ahb::Master<rx::Bench, Val_rx_host_tb>;
