// Host driver and window checks of the receiver bench

#include "rx_host.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>

namespace rxtb {

namespace {

constexpr double kCfoScale = 4096.0;

uint64_t ceil_div(int64_t a, int64_t b) { return a <= 0 ? 0 : static_cast<uint64_t>((a + b - 1) / b); }

// First cycle from c on whose time is at or past t, on the 40-bit circle
uint64_t first_at_or_past(const Bench& b, uint64_t c, int64_t t) {
  int64_t need = time_diff(wrap(t), wrap(b.time_of(c)));
  return c + ceil_div(need, kUnitsPerCycle);
}

// Cycle of the ADC word that holds tap 0 of the source's last chip on its earliest path
uint64_t last_chip_word(const Bench& b, const ChannelSource& s) {
  const al_channel::Config& c = s.config();
  double earliest = c.paths[0].delay;
  for (const auto& p : c.paths) earliest = std::min(earliest, p.delay);
  double tap0 = static_cast<double>(s.t_first()) + al_channel::kChipUnits * static_cast<double>(s.chip_count() - 1);
  double last_chip = s.to_bench(tap0 + c.tau + earliest);
  return b.cycle_at(static_cast<double>(b.word_grid(static_cast<int64_t>(std::floor(last_chip)))));
}

}  // namespace

WindowConfig config_for(const al::Desc& d) {
  WindowConfig c;
  c.code = d.code_index;
  c.sfd = d.sfd;
  c.symlen = d.sym_len == al::kSym128 ? AL_RX_SYMLEN_128 : AL_RX_SYMLEN_512;
  c.burst = d.burst_mode;
  c.scrambler = d.scr_seed;
  return c;
}

Record decode_record(const std::array<uint32_t, 5>& words) {
  Record r;
  r.words = words;
  r.valid = (words[0] & AL_RX_REC_VALID) != 0;
  r.status = static_cast<int>((words[0] & AL_RX_REC_STATUS_MASK) >> AL_RX_REC_STATUS_SHIFT);
  r.buffer = static_cast<int>((words[0] & AL_RX_REC_BUFFER_MASK) >> AL_RX_REC_BUFFER_SHIFT);
  r.held = (words[0] & AL_RX_REC_HELD) != 0;
  r.length = static_cast<int>((words[0] & AL_RX_REC_LEN_MASK) >> AL_RX_REC_LEN_SHIFT);
  r.ts = words[1] | (static_cast<uint64_t>(words[2] & AL_RX_REC_TS_HI_MASK) << 32);
  r.fp_index = static_cast<int>((words[3] & AL_RX_REC_FP_INDEX_MASK) >> AL_RX_REC_FP_INDEX_SHIFT);
  r.peak = static_cast<int>((words[3] & AL_RX_REC_PEAK_MASK) >> AL_RX_REC_PEAK_SHIFT);
  int cfo = static_cast<int>((words[4] & AL_RX_REC_CFO_MASK) >> AL_RX_REC_CFO_SHIFT);
  r.cfo = cfo >= 2048 ? cfo - 4096 : cfo;
  r.corrections = static_cast<int>((words[4] & AL_RX_REC_CORRECTIONS_MASK) >> AL_RX_REC_CORRECTIONS_SHIFT);
  return r;
}

void Figures::print(const char* title) const {
  std::printf("%s: %d of %d beacons received", title, received, beacons);
  if (received > 0) {
    std::printf(", timestamp error max %.1f units (%d within 16, %d within 64), acquisition %.1f symbols mean, "
                "%.1f max, record %" PRId64 " cycles after the last chip's word at most, CFO error max %.4f turns",
                timestamp_max, timestamp_half, timestamp_two, acquire_sum / received, acquire_max, record_gap_max,
                cfo_error_max);
  }
  if (falls_checked > 0) {
    std::printf(", o_rx_en fall %" PRId64 " to %" PRId64 " cycles after the last chip's word over %d frames",
                fall_gap_min, fall_gap_max, falls_checked);
    if (fall_gap_max_payload > INT64_MIN) std::printf(", %" PRId64 " at most with payload", fall_gap_max_payload);
    if (fall_gap_max_bare > INT64_MIN) std::printf(", %" PRId64 " at most without", fall_gap_max_bare);
  }
  if (irq_latency_max >= 0) std::printf(", o_irq %d to %d cycles after the end", irq_latency_min, irq_latency_max);
  if (psdu_errors + timestamp_misses + acquire_late + early_falls > 0)
    std::printf(", %d PSDU errors, %d timestamps out of tolerance, %d late locks, %d early o_rx_en falls", psdu_errors,
                timestamp_misses, acquire_late, early_falls);
  std::printf("\n");
  std::fflush(stdout);
}

Host::Host(Bench& bench) : b_(bench) {}

// Buffers

void Host::fill_buffer(int buffer) {
  std::vector<Beat> beats(256);
  for (uint32_t k = 0; k < 256; k++) {
    uint32_t value = static_cast<uint32_t>(al_channel::splitmix64(pattern_++));
    beats[k].addr = AL_RX_BUF_OFFSET(static_cast<uint32_t>(buffer)) + 4 * k;
    beats[k].write = true;
    beats[k].wdata = value;
    mirror_[static_cast<size_t>(256 * buffer) + k] = value;
    known_[static_cast<size_t>(256 * buffer) + k] = true;
  }
  b_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) {
      b_.fail("buffer %d fill: write 0x%03x got ERROR", buffer, beat.addr);
      break;
    }
  }
}

void Host::init() {
  b_.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE, false, "IRQ_ENABLE");
  fill_buffers();
}

void Host::fill_buffers() {
  fill_buffer(0);
  fill_buffer(1);
}

int Host::check_buffer(int buffer, const char* what, bool soft) {
  std::vector<Beat> beats(256);
  for (uint32_t k = 0; k < 256; k++) beats[k].addr = AL_RX_BUF_OFFSET(static_cast<uint32_t>(buffer)) + 4 * k;
  b_.transfer(beats);
  int wrong = 0;
  for (uint32_t k = 0; k < 256; k++) {
    uint32_t expect = mirror_[static_cast<size_t>(256 * buffer) + k];
    if (!known_[static_cast<size_t>(256 * buffer) + k] && !beats[k].error) continue;
    if (beats[k].error || beats[k].rdata != expect) {
      if (wrong++ < 4 && !soft)
        b_.fail("%s: buffer %d word %u reads 0x%08x%s, expected 0x%08x", what, buffer, k, beats[k].rdata,
                beats[k].error ? " (ERROR)" : "", expect);
      if (soft) mirror_[static_cast<size_t>(256 * buffer) + k] = beats[k].rdata;
    }
  }
  return wrong;
}

// Windows

void Host::configure(const WindowConfig& c) {
  uint64_t open = wrap(c.t_open);
  std::vector<Beat> beats(9);
  uint32_t values[9][2] = {
      {AL_RX_W_OPEN_LO_OFFSET, static_cast<uint32_t>(open)},
      {AL_RX_W_OPEN_HI_OFFSET, static_cast<uint32_t>(open >> 32)},
      {AL_RX_W_TIMEOUT_OFFSET, c.timeout},
      {AL_RX_W_PHY_OFFSET, static_cast<uint32_t>(c.symlen) | (static_cast<uint32_t>(c.burst) << 4) |
                               (static_cast<uint32_t>(c.code) << AL_RX_W_PHY_CODE_SHIFT) |
                               (static_cast<uint32_t>(c.sfd) << AL_RX_W_PHY_SFD_SHIFT)},
      {AL_RX_W_SCRAMBLER_OFFSET, c.scrambler},
      {AL_RX_W_ANTD_OFFSET, c.antd},
      {AL_RX_W_ACQ_OFFSET, c.acq},
      {AL_RX_W_CIR_OFFSET, c.cir},
      {AL_RX_W_LEAD_OFFSET, static_cast<uint32_t>(c.lead)},
  };
  for (size_t k = 0; k < 9; k++) {
    beats[k].addr = values[k][0];
    beats[k].write = true;
    beats[k].wdata = values[k][1];
  }
  b_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) b_.fail("configuration write 0x%03x got ERROR", beat.addr);
  }
}

int Host::expected_buffer() const {
  if (!held_[0]) return 0;
  if (!held_[1]) return 1;
  return -1;
}

Window Host::start(const WindowConfig& c, std::vector<Beat>* after) {
  if (c.configure) configure(c);
  Window w;
  w.cfg = c;
  w.buffer = expected_buffer();

  // Start, any beats the test adds, then a STATUS read
  std::vector<Beat> beats(1);
  beats[0].addr = AL_RX_CTRL_OFFSET;
  beats[0].write = true;
  beats[0].wdata = AL_RX_CTRL_START | (c.at_time ? AL_RX_CTRL_AT_TIME : 0u) | c.extra_ctrl;
  if (after) beats.insert(beats.end(), after->begin(), after->end());
  beats.push_back(Beat());
  beats.back().addr = AL_RX_STATUS_OFFSET;
  b_.transfer(beats);
  if (after) std::copy(beats.begin() + 1, beats.end() - 1, after->begin());
  if (beats[0].error) {
    uint32_t error = read_error(true);
    b_.fail("start refused, ERROR 0x%02x", error);
    return w;
  }
  w.taken = true;
  w.c_d = beats[0].data_cycle;
  expect_timing(w);
  sample(w, beats.back());
  return w;
}

Window Host::adopt(const WindowConfig& c, uint64_t c_d, int buffer) {
  Window w;
  w.cfg = c;
  w.buffer = buffer;
  w.taken = true;
  w.c_d = c_d;
  expect_timing(w);
  return w;
}

// Expected rise, sampling start and timeout from the window rules
void Host::expect_timing(Window& w) {
  const WindowConfig& c = w.cfg;
  int64_t lead_units = kUnitsPerCycle * c.lead;
  uint64_t c_min = w.c_d + kStartLatency;
  w.t_open = c.at_time ? c.t_open : b_.time_of(c_min) + lead_units;
  w.c_r = first_at_or_past(b_, c_min, w.t_open - lead_units);
  w.c_search = first_at_or_past(b_, w.c_r, w.t_open);
  w.c_t = first_at_or_past(b_, w.c_r + 1, w.t_open + static_cast<int64_t>(c.timeout));
}

void Host::start_refused(const WindowConfig& c, uint32_t error_bit, const char* what) {
  configure(c);
  uint32_t before = read_error(true);
  if (before) b_.fail("%s: ERROR 0x%02x already set before the start", what, before);
  std::vector<Beat> beats(2);
  beats[0].addr = AL_RX_CTRL_OFFSET;
  beats[0].write = true;
  beats[0].wdata = AL_RX_CTRL_START | (c.at_time ? AL_RX_CTRL_AT_TIME : 0u) | c.extra_ctrl;
  beats[1].addr = AL_RX_STATUS_OFFSET;
  b_.transfer(beats);
  if (!beats[0].error) b_.fail("%s: start taken, expected an ERROR response", what);
  int phase = static_cast<int>(beats[1].rdata & AL_RX_STATUS_PHASE_MASK);
  uint32_t error = read_error(true);
  if (error != error_bit) b_.fail("%s: ERROR reads 0x%02x, expected 0x%02x", what, error, error_bit);

  // Nothing may start: no new phase and no o_rx_en edge past the start latency
  size_t edges = b_.rx_en_edges().size();
  uint64_t since = beats[0].data_cycle;
  b_.idle(kStartLatency + 4);
  uint32_t after = b_.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS after a refused start");
  int phase_after = static_cast<int>(after & AL_RX_STATUS_PHASE_MASK);
  if (b_.rx_en_edges().size() != edges) b_.fail("%s: o_rx_en moved after the refused start in cycle %" PRIu64, what, since);
  if (phase_after != phase) b_.fail("%s: PHASE went from %s to %s after the refused start", what, phase_name(phase), phase_name(phase_after));
}

uint32_t Host::read_error(bool clear) {
  uint32_t error = b_.expect_read(AL_RX_ERROR_OFFSET, false, "ERROR read");
  if (clear && error) {
    b_.expect_write(AL_RX_ERROR_OFFSET, error, false, "ERROR clear");
    uint32_t status = b_.expect_read(AL_RX_IRQ_STATUS_OFFSET, false, "IRQ_STATUS read");
    if (status & AL_RX_IRQ_ERROR) b_.expect_write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_ERROR, false, "IRQ clear");
  }
  return error;
}

void Host::inject(const Beat& beat, std::function<void(const Beat&)> done) {
  inject_.push_back({beat, std::move(done)});
}

void Host::sample(Window& w, const Beat& beat) {
  if (beat.error) {
    b_.fail("STATUS read got ERROR");
    return;
  }
  uint64_t cycle = beat.data_cycle;
  uint32_t value = beat.rdata;
  int phase = static_cast<int>(value & AL_RX_STATUS_PHASE_MASK);
  uint64_t previous = w.status.empty() ? 0 : w.status.back().first;
  int previous_phase = w.status.empty() ? -1 : static_cast<int>(w.status.back().second & AL_RX_STATUS_PHASE_MASK);
  w.status.push_back({cycle, value});
  if (w.first_phase[static_cast<size_t>(phase)] < 0 && cycle > w.c_d) {
    w.first_phase[static_cast<size_t>(phase)] = static_cast<int64_t>(cycle);
  }
  if (!w.ended && w.taken && cycle > w.c_d && phase == kPhaseIdle) {
    w.ended = true;
    w.c_e = cycle - 1;
    w.c_e_exact = previous == cycle - 1 && previous_phase != kPhaseIdle;
  }

  // A phase that goes back shows that a later window started right after this one ended
  if (!w.ended && w.taken && cycle > w.c_d && previous_phase > phase && phase != kPhaseIdle) {
    w.ended = true;
    w.c_e = previous;
    w.c_e_exact = false;
  }
  w.phase_now = phase;
  w.sample_cycle = cycle;
}

void Host::watch(Window& w, uint64_t limit, const std::function<bool(const Window&)>& until) {
  std::vector<std::function<void(const Beat&)>> callbacks;
  bool timed_out = false;
  b_.stream(
      [&](Beat& beat) {
        if (hook_) hook_(w);
        bool stop = until ? until(w) : (w.ended && b_.cycle() >= w.c_e + 5);
        if (stop && inject_.empty()) return false;
        if (b_.cycle() >= limit) {
          timed_out = true;
          return false;
        }
        if (!inject_.empty()) {
          beat = inject_.front().first;
          callbacks.push_back(std::move(inject_.front().second));
          inject_.pop_front();
        } else {
          beat = Beat();
          beat.addr = AL_RX_STATUS_OFFSET;
          callbacks.push_back([this, &w](const Beat& done) { sample(w, done); });
        }
        return true;
      },
      [&](const Beat& beat, size_t index) {
        if (index < callbacks.size() && callbacks[index]) callbacks[index](beat);
      });
  if (timed_out) b_.fail("window started in cycle %" PRIu64 " still %s at the cycle limit", w.c_d, phase_name(w.phase_now));

  // Pin edges since the start
  for (const Edge& e : b_.rx_en_edges()) {
    if (e.cycle <= w.c_d) continue;
    if (e.level && !w.rose) {
      w.rose = true;
      w.rise = e.cycle;
    } else if (!e.level && w.rose && !w.fell) {
      w.fell = true;
      w.fall = e.cycle;
    }
  }
}

bool Host::rx_en_at(uint64_t cycle) const {
  bool level = false;
  for (const Edge& e : b_.rx_en_edges()) {
    if (e.cycle > cycle) break;
    level = e.level;
  }
  return level;
}

void Host::check_window(Window& w, const Expect& e) {
  if (!w.taken) return;
  if (!w.ended) {
    b_.fail("window did not end");
    return;
  }

  // The end cycle from o_rx_en where the window ends with it high
  if (w.rose && w.fell && w.fall > w.c_e + 1 && !w.saw(kPhaseDecode)) {
    b_.fail("o_rx_en fell in cycle %" PRIu64 ", after the window ended in %" PRIu64, w.fall, w.c_e);
  }
  bool ends_high = w.rose && (!w.saw(kPhaseDecode));
  if (ends_high && w.fell && !w.c_e_exact) {
    w.c_e = w.fall - 1;
    w.c_e_exact = true;
  }
  if (ends_high && w.fell && w.fall != w.c_e + 1) {
    b_.fail("o_rx_en fell in cycle %" PRIu64 ", STATUS shows the window ended in %" PRIu64, w.fall, w.c_e);
  }

  // Pending from the cycle after the start, o_rx_en rise
  if (!w.status.empty() && w.status.front().first == w.c_d + 1 &&
      (w.status.front().second & AL_RX_STATUS_PHASE_MASK) != kPhasePending && w.c_e > w.c_d) {
    b_.fail("PHASE in the cycle after the start is %s, expected PENDING",
            phase_name(static_cast<int>(w.status.front().second & AL_RX_STATUS_PHASE_MASK)));
  }
  if (e.rise) {
    if (!w.rose) {
      b_.fail("o_rx_en never rose, expected in cycle %" PRIu64, w.c_r);
    } else if (w.rise != w.c_r) {
      b_.fail("o_rx_en rose in cycle %" PRIu64 ", expected %" PRIu64 " (start data phase %" PRIu64 ", lead %d)",
              w.rise, w.c_r, w.c_d, w.cfg.lead);
    }
  } else if (w.rose) {
    b_.fail("o_rx_en rose in cycle %" PRIu64 ", expected to stay low", w.rise);
  }

  // Every STATUS sample against the pins and the window's rules
  int wrong = 0;
  for (const auto& [cycle, value] : w.status) {
    if (cycle > w.c_e + 1) break;
    int phase = static_cast<int>(value & AL_RX_STATUS_PHASE_MASK);
    bool pin = rx_en_at(cycle);
    bool bit = (value & AL_RX_STATUS_RX_EN) != 0;
    bool phase_high = phase >= kPhaseLead && phase <= kPhaseData;
    bool owned_expected = cycle >= w.c_d + 1 && cycle <= w.c_e + 1;
    std::string problem;
    if (bit != pin) problem = "RX_EN differs from o_rx_en";
    if (phase_high != pin) problem = "o_rx_en does not match the phase";
    if (cycle <= w.c_e && phase == kPhaseIdle) problem = "IDLE before the end";
    if (cycle > w.c_e && phase != kPhaseIdle) problem = "not IDLE after the end";
    if (w.rose && cycle >= w.c_r && cycle < w.c_search && cycle <= w.c_e && phase != kPhaseLead)
      problem = "expected LEAD";
    if (w.rose && cycle == w.c_search && cycle <= w.c_e && phase != kPhaseSearch) problem = "expected SEARCH";
    if (cycle < w.c_r && cycle <= w.c_e && phase != kPhasePending) problem = "expected PENDING";
    if (w.buffer >= 0 && (((value >> (4 + w.buffer)) & 1) != 0) != owned_expected)
      problem = owned_expected ? "buffer not shown owned" : "buffer shown owned outside the window";
    if (w.buffer >= 0 && ((value >> (5 - w.buffer)) & 1) != 0) problem = "the other buffer shown owned";
    if (!problem.empty() && wrong++ < 6) {
      b_.fail("STATUS 0x%02x in cycle %" PRIu64 " (%s, o_rx_en %d): %s; start %" PRIu64 ", rise %" PRIu64
              ", search %" PRIu64 ", end %" PRIu64,
              value, cycle, phase_name(phase), pin, problem.c_str(), w.c_d, w.c_r, w.c_search, w.c_e);
    }
  }

  // Phases in order
  int last = 0;
  for (int p = kPhasePending; p <= kPhaseDecode; p++) {
    if (!w.saw(p)) continue;
    if (p < last) b_.fail("phase %s came after %s", phase_name(p), phase_name(last));
    last = p;
  }

  // The interrupt follows the record
  for (const Edge& edge : b_.irq_edges()) {
    if (edge.cycle > w.c_e && edge.cycle <= w.c_e + 8 && edge.level && !w.irq_rose) {
      w.irq_rose = true;
      w.irq_rise = edge.cycle;
    }
  }
  if (!e.dropped) {
    if (!w.irq_rose) {
      b_.fail("o_irq did not rise after the window ended in cycle %" PRIu64, w.c_e);
    } else {
      int latency = static_cast<int>(static_cast<int64_t>(w.irq_rise) - static_cast<int64_t>(w.c_e));
      figures_.irq_latency_min = std::min(figures_.irq_latency_min, latency);
      figures_.irq_latency_max = std::max(figures_.irq_latency_max, latency);
      if (w.c_e_exact && (latency < kEndLatency || latency > kEndLatency + 1))
        b_.fail("o_irq rose %d cycles after the window ended, expected %d", latency, kEndLatency);
    }
  }
  check_poll_window(b_, w);

  // Timeout rule
  if (e.status == AL_RX_TIMEOUT && w.rose) {
    if (w.c_e != w.c_t - 1)
      b_.fail("TIMEOUT window ended in cycle %" PRIu64 ", expected %" PRIu64 " (c_t - 1)", w.c_e, w.c_t - 1);
  }
  if (w.rose && !w.saw(kPhaseSfd) && w.c_e >= w.c_t && e.status != AL_RX_TIMEOUT && e.status >= 0)
    b_.fail("window without lock went on past its timeout cycle %" PRIu64, w.c_t);
}

// Records

Record Host::read_record() {
  std::vector<Beat> beats(5);
  uint32_t addrs[5] = {AL_RX_REC_STATUS_OFFSET, AL_RX_REC_TS_LO_OFFSET, AL_RX_REC_TS_HI_OFFSET, AL_RX_REC_PATH_OFFSET,
                       AL_RX_REC_CFO_OFFSET};
  for (size_t k = 0; k < 5; k++) beats[k].addr = addrs[k];
  b_.transfer(beats);
  std::array<uint32_t, 5> words{};
  for (size_t k = 0; k < 5; k++) {
    if (beats[k].error) b_.fail("record read 0x%03x got ERROR", beats[k].addr);
    words[k] = beats[k].rdata;
  }
  return decode_record(words);
}

void Host::pop() {
  b_.expect_write(AL_RX_REC_POP_OFFSET, 1, false, "REC_POP");
  model_pop();
}

void Host::model_pop() {
  if (fifo_.empty()) return;
  auto [status, buffer] = fifo_.front();
  fifo_.pop_front();
  if (status == AL_RX_OK || status == AL_RX_CRC_ERROR) held_[static_cast<size_t>(buffer)] = false;
}

void Host::reset_model() {
  fifo_.clear();
  held_ = {false, false};
}

void Host::finish(Window& w, const Expect& given, Record* out) {
  Expect e = given;
  check_window(w, e);

  // Interrupt status, then the record model
  uint32_t irq = b_.expect_read(AL_RX_IRQ_STATUS_OFFSET, false, "IRQ_STATUS");
  Record r;
  bool own = false;
  if (e.dropped) {
    if (irq & AL_RX_IRQ_DONE) b_.fail("IRQ_STATUS.DONE set for a dropped record");
    uint32_t error = read_error(true);
    if (!(error & AL_RX_ERROR_RECORD_OVF)) b_.fail("dropped record did not set RECORD_OVF (ERROR 0x%02x)", error);
  } else {
    if (!(irq & AL_RX_IRQ_DONE)) b_.fail("IRQ_STATUS.DONE not set after the window's record");
    b_.expect_write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_DONE, false, "IRQ clear");
    if (b_.expect_read(AL_RX_IRQ_STATUS_OFFSET, false, "IRQ_STATUS") & AL_RX_IRQ_DONE)
      b_.fail("IRQ_STATUS.DONE did not clear");

    // The window's own record is at the head when the FIFO held nothing else
    own = fifo_.empty();
    if (own) {
      r = read_record();
      check_poll_record(b_, w, r);
      if (out) *out = r;
      if (e.status < 0) e.status = r.status;
    }
    if (e.status < 0) e.status = AL_RX_TIMEOUT;
    fifo_.push_back({e.status, w.buffer});
    if (e.status == AL_RX_OK || e.status == AL_RX_CRC_ERROR) held_[static_cast<size_t>(w.buffer)] = true;
  }
  uint32_t count = b_.expect_read(AL_RX_REC_COUNT_OFFSET, false, "REC_COUNT") & AL_RX_REC_COUNT_MASK;
  if (count != fifo_.size()) b_.fail("REC_COUNT reads %u, expected %zu", count, fifo_.size());
  uint32_t status = b_.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS");
  for (int buffer = 0; buffer < 2; buffer++) {
    bool bit = ((status >> (6 + buffer)) & 1) != 0;
    if (bit != held_[static_cast<size_t>(buffer)])
      b_.fail("STATUS shows buffer %d %sheld, expected %sheld", buffer, bit ? "" : "not ", bit ? "not " : "");
  }

  // A window that ran to the decoders ends within the record bound of the last chip's word
  bool decoded = w.saw(kPhaseDecode) || (own && (r.status == AL_RX_OK || r.status == AL_RX_CRC_ERROR));
  if (e.beacon && w.ended && decoded) {
    int64_t record_gap = static_cast<int64_t>(w.c_e) - static_cast<int64_t>(last_chip_word(b_, *e.beacon));
    figures_.record_gap_max = std::max(figures_.record_gap_max, record_gap);
    if (record_gap > kRecordLatencyMax)
      b_.fail("window ended %" PRId64 " cycles after the ADC word of the last chip, more than %d", record_gap,
              kRecordLatencyMax);
  }
  check_fall(w, e, own ? r.status : given.status);
  if (!own) return;
  if (e.beacon) figures_.beacons++;

  if (!r.valid) b_.fail("REC_STATUS.VALID is 0 with a record stored");
  if (given.status < 0 && r.status == AL_RX_TIMEOUT && w.rose && w.c_e != w.c_t - 1)
    b_.fail("TIMEOUT window ended in cycle %" PRIu64 ", expected %" PRIu64 " (c_t - 1)", w.c_e, w.c_t - 1);
  if (r.status != e.status)
    b_.fail("record status %s, expected %s", status_name(r.status), status_name(e.status));
  if (r.buffer != w.buffer) b_.fail("record names buffer %d, the window took %d", r.buffer, w.buffer);
  bool hold = r.status == AL_RX_OK || r.status == AL_RX_CRC_ERROR;
  if (r.held != hold) b_.fail("record HELD is %d for status %s", r.held, status_name(r.status));

  // Fields that exist only once the SFD is found or the decoders end
  bool sfd_found = w.saw(kPhaseData);
  int phase_at_end = kPhaseIdle;
  for (const auto& [cycle, value] : w.status) {
    if (cycle <= w.c_e) phase_at_end = static_cast<int>(value & AL_RX_STATUS_PHASE_MASK);
  }
  bool sfd_maybe = sfd_found || phase_at_end == kPhaseSfd;
  if (!sfd_maybe && (r.ts != 0 || r.words[3] != 0 || (r.words[4] & AL_RX_REC_CFO_MASK) != 0))
    b_.fail("record has timestamp 0x%010" PRIx64 ", path 0x%08x, CFO %d without an SFD", r.ts, r.words[3], r.cfo);
  if (sfd_found && r.peak == 0) b_.fail("record peak magnitude is 0 with the SFD found");
  if (!hold && r.corrections != 0) b_.fail("record counts %d RS corrections without the decoders' end", r.corrections);
  int expect_length = e.beacon ? e.beacon->config().desc.psdu_len : -1;
  switch (r.status) {
    case AL_RX_OK:
    case AL_RX_CRC_ERROR:
      if (expect_length >= 0 && r.length != expect_length)
        b_.fail("record PSDU length %d, expected %d", r.length, expect_length);
      break;
    case AL_RX_PHR_ERROR:
      // A refused PHR is not a good one, so its record reads 0 whatever it announced
      if (r.length != 0) b_.fail("PHR_ERROR record PSDU length %d, expected 0", r.length);
      break;
    case AL_RX_TIMEOUT:
    case AL_RX_SFD_TIMEOUT:
      if (r.length != 0) b_.fail("%s record PSDU length %d, expected 0", status_name(r.status), r.length);
      break;
    default:
      if (!sfd_found && r.length != 0) b_.fail("record PSDU length %d before the PHR", r.length);
      if (sfd_found && r.length != 0 && r.length != expect_length)
        b_.fail("record PSDU length %d, expected 0 or %d", r.length, expect_length);
      break;
  }
  if (e.beacon && sfd_found) check_beacon(w, r, e);
  if (e.pop) pop();
}

// o_rx_en against the ADC word that holds the last chip of a frame the window took
void Host::check_fall(const Window& w, const Expect& e, int status) {
  if (!e.beacon || !w.taken || !w.ended || !w.rose) return;
  const al::Desc& d = e.beacon->config().desc;
  if (d.code_index != w.cfg.code || !w.saw(kPhaseData)) return;

  // Skip a window whose status is not known to the bench unless it reached the decoders
  if (status < 0 && !w.saw(kPhaseDecode)) return;

  uint64_t c_word = last_chip_word(b_, *e.beacon);
  const char* outcome = status < 0 ? "status unknown" : status_name(status);
  if (!w.fell) {
    b_.fail("o_rx_en did not fall after the ADC word of the last chip in cycle %" PRIu64 " (%s, window started in "
            "cycle %" PRIu64 ", PSDU %d bytes, burst mode %d)",
            c_word, outcome, w.c_d, d.psdu_len, d.burst_mode);
    return;
  }
  int64_t fall_gap = static_cast<int64_t>(w.fall) - static_cast<int64_t>(c_word);
  b_.note("o_rx_en fell %" PRId64 " cycles after the last chip's word (%s, PSDU %d bytes, burst mode %d)", fall_gap,
          outcome, d.psdu_len, d.burst_mode);

  // A refused PHR ends the window at the PHR decision, which has its own bound
  if (status == AL_RX_PHR_ERROR) return;

  figures_.falls_checked++;
  figures_.fall_gap_min = std::min(figures_.fall_gap_min, fall_gap);
  figures_.fall_gap_max = std::max(figures_.fall_gap_max, fall_gap);
  int64_t& largest = d.psdu_len > 0 ? figures_.fall_gap_max_payload : figures_.fall_gap_max_bare;
  largest = std::max(largest, fall_gap);
  if (fall_gap > kEnFallMax)
    b_.fail("o_rx_en fell in cycle %" PRIu64 ", %" PRId64 " cycles after the ADC word of the last chip in cycle %" PRIu64
            ", more than %d (%s, window started in cycle %" PRIu64 ", PSDU %d bytes, burst mode %d)",
            w.fall, fall_gap, c_word, kEnFallMax, outcome, w.c_d, d.psdu_len, d.burst_mode);
}

double Host::first_symbol_in_window(const Window& w, const ChannelSource& s) const {
  // Symbol starts of the earliest path on the receiver's clock
  const al_channel::Config& c = s.config();
  double earliest = c.paths[0].delay;
  for (const auto& p : c.paths) earliest = std::min(earliest, p.delay);
  double t_open = static_cast<double>(w.t_open);
  for (int j = 0; j <= 1100; j++) {
    double start = s.to_bench(s.truth().t_first + c.tau + earliest + static_cast<double>(kSymbolUnits) * j);
    if (start >= t_open) return start;
  }
  return t_open;
}

void Host::check_beacon(Window& w, const Record& r, const Expect& e) {
  const ChannelSource& s = *e.beacon;
  const al_channel::Truth& truth = s.truth();
  const al::Desc& d = s.config().desc;

  // Timestamp against the true arrival on the receiver's clock
  double expect = s.to_bench_rx(truth.arrival_rx) - static_cast<double>(w.cfg.antd);
  int64_t whole = static_cast<int64_t>(std::floor(expect));
  double error = static_cast<double>(time_diff(r.ts, wrap(whole))) - (expect - static_cast<double>(whole));
  if (e.check_timestamp && std::fabs(error) > e.timestamp_tolerance) figures_.timestamp_misses++;
  if (e.check_timestamp && !e.soft) {
    if (std::fabs(error) > e.timestamp_tolerance)
      b_.fail("timestamp 0x%010" PRIx64 " is %.2f units from the arrival %.2f less the antenna delay %u", r.ts, error,
              expect, w.cfg.antd);
  }

  // Carrier offset per preamble symbol of the receiver's clock
  double turns = s.config().carrier_ppm * 1e-6 * al_channel::kCarrierCyclesPerUnit * kSymbolUnits *
                 (1.0 + s.config().clock_ppm * 1e-6);
  turns -= std::floor(turns + 0.5);
  double cfo_error = static_cast<double>(r.cfo) / kCfoScale - turns;
  cfo_error -= std::floor(cfo_error + 0.5);

  // Acquisition time from the first preamble symbol inside the window to lock
  double first_symbol = first_symbol_in_window(w, s);
  double acquire = w.saw(kPhaseSfd) ? (static_cast<double>(b_.time_of(w.first(kPhaseSfd) - 1)) - first_symbol) /
                                          static_cast<double>(kSymbolUnits)
                                    : -1.0;

  if (r.status == AL_RX_OK) {
    figures_.received++;
    double magnitude = std::fabs(error);
    figures_.timestamp_max = std::max(figures_.timestamp_max, magnitude);
    if (magnitude <= 16.0) figures_.timestamp_half++;
    if (magnitude <= 64.0) figures_.timestamp_two++;
    figures_.acquire_sum += acquire;
    figures_.acquire_max = std::max(figures_.acquire_max, acquire);
    figures_.cfo_error_max = std::max(figures_.cfo_error_max, std::fabs(cfo_error));
  }
  b_.note("%s %s, ts error %.2f units, acquisition %.1f symbols, CFO %d (%.4f turns off), first path %d, peak %d, "
          "%d corrections",
          status_name(r.status), r.status == AL_RX_OK ? "received" : "recorded", error, acquire, r.cfo, cfo_error,
          r.fp_index, r.peak, r.corrections);
  if (r.status != AL_RX_OK) return;

  // Clean-channel limits
  const al_channel::Config& c = s.config();
  if (!c.noise) {
    if (std::fabs(cfo_error) > 0.03)
      b_.fail("carrier-offset estimate %d is %.4f turns from the channel's %.4f", r.cfo, cfo_error, turns);
    if (r.corrections != e.corrections)
      b_.fail("record counts %d RS corrections, expected %d", r.corrections, e.corrections);
  }
  int remaining = d.preamble_len - static_cast<int>(std::ceil((first_symbol - s.to_bench(truth.t_first + c.tau)) /
                                                               static_cast<double>(kSymbolUnits) - 1e-9));
  if (remaining >= kAcquireSymbolsMax && acquire > kAcquireSymbolsMax + 1 && e.soft) figures_.acquire_late++;
  if (remaining >= kAcquireSymbolsMax && acquire > kAcquireSymbolsMax + 1 && !e.soft)
    b_.fail("lock %.1f symbols after the first preamble symbol in the window, more than %d", acquire,
            kAcquireSymbolsMax);

  // o_rx_en against the ADC word that holds the last chip
  uint64_t c_word = last_chip_word(b_, s);
  if (w.fell) {
    int64_t fall_gap = static_cast<int64_t>(w.fall) - static_cast<int64_t>(c_word);
    if (fall_gap < 0 && e.soft) figures_.early_falls++;
    if (fall_gap < 0 && !e.soft)
      b_.fail("o_rx_en fell %" PRId64 " cycles before the ADC word of the last chip", -fall_gap);
  }

  if (expect_psdu(w.buffer, truth.psdu, "PSDU", e.soft) != 0) figures_.psdu_errors++;
}

int Host::expect_psdu(int buffer, const std::vector<uint8_t>& bytes, const char* what, bool soft) {
  // Bytes as sent, zero to the end of the last word, later words as they were
  size_t base = static_cast<size_t>(256 * buffer);
  for (size_t k = 0; k < (bytes.size() + 3) / 4; k++) {
    uint32_t word = 0;
    for (size_t lane = 0; lane < 4; lane++) {
      size_t index = 4 * k + lane;
      if (index < bytes.size()) word |= static_cast<uint32_t>(bytes[index]) << (8 * lane);
    }
    mirror_[base + k] = word;
    known_[base + k] = true;
  }
  return check_buffer(buffer, what, soft);
}

void Host::forget(int buffer, size_t bytes) {
  for (size_t k = 0; k < (bytes + 3) / 4 && k < 256; k++) known_[static_cast<size_t>(256 * buffer) + k] = false;
}

}  // namespace rxtb
