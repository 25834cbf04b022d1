// Receiver top-level cases at the limits of the synchronisation rules

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>

#include "rx_cases.h"

namespace rxtb {

namespace {

using al_channel::Complex;

constexpr int kPreambleMax = 1024;

// Two paths of the noise-multiple cases, the first 10 samples before the later one, at an Eb/N0
// that puts the later path near 25 times the floor of a window sum of about 20 symbols
constexpr double kSeparation = 320.0;
constexpr double kNoiseCaseEbn0 = 13.0;
constexpr int kNoiseCaseFraction = 0x50;

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

// Window sample 0: the first ADC sample at or after T_open
int64_t sample_zero(const Bench& b, int64_t t_open) {
  return b.adc_phase() + kSampleUnits * (floor_div(t_open - b.adc_phase() - 1, kSampleUnits) + 1);
}

double window_position(int64_t sample0, double time) {
  return (time - static_cast<double>(sample0)) / (kSampleUnits * kSymbolSamples);
}

// Cycle in which the ADC word holding a bench time is presented
uint64_t word_cycle_of(const Bench& b, double time) {
  return b.cycle_at(static_cast<double>(b.word_grid(static_cast<int64_t>(std::floor(time)))));
}

uint32_t acq_with(int symbols, int verify) {
  return (AL_RX_W_ACQ_RESET & ~(AL_RX_W_ACQ_SYMBOLS_MASK | AL_RX_W_ACQ_VERIFY_MASK)) |
         (static_cast<uint32_t>(symbols) << AL_RX_W_ACQ_SYMBOLS_SHIFT) |
         (static_cast<uint32_t>(verify) << AL_RX_W_ACQ_VERIFY_SHIFT);
}

uint32_t cir_with(int fp, int noise) {
  return (AL_RX_W_CIR_RESET & AL_RX_W_CIR_SYMBOLS_MASK) | (static_cast<uint32_t>(fp) << AL_RX_W_CIR_FP_SHIFT) |
         (static_cast<uint32_t>(noise) << AL_RX_W_CIR_NOISE_SHIFT);
}

int cmag(int64_t re, int64_t im) {
  int64_t l = std::max(std::llabs(re), std::llabs(im));
  int64_t s = std::min(std::llabs(re), std::llabs(im));
  return static_cast<int>(std::max(l, l - l / 8 + s / 2));
}

// The W_ register writes of a window, W_CIR only where asked
std::vector<Beat> window_writes(const WindowConfig& c, bool with_cir) {
  uint64_t open = wrap(c.t_open);
  std::vector<Beat> beats = {
      write_beat(AL_RX_W_OPEN_LO_OFFSET, static_cast<uint32_t>(open)),
      write_beat(AL_RX_W_OPEN_HI_OFFSET, static_cast<uint32_t>(open >> 32)),
      write_beat(AL_RX_W_TIMEOUT_OFFSET, c.timeout),
      write_beat(AL_RX_W_PHY_OFFSET, static_cast<uint32_t>(c.symlen) | (static_cast<uint32_t>(c.burst) << 4) |
                                         (static_cast<uint32_t>(c.code) << AL_RX_W_PHY_CODE_SHIFT) |
                                         (static_cast<uint32_t>(c.sfd) << AL_RX_W_PHY_SFD_SHIFT)),
      write_beat(AL_RX_W_SCRAMBLER_OFFSET, c.scrambler),
      write_beat(AL_RX_W_ANTD_OFFSET, c.antd),
      write_beat(AL_RX_W_ACQ_OFFSET, c.acq),
      write_beat(AL_RX_W_LEAD_OFFSET, static_cast<uint32_t>(c.lead)),
  };
  if (with_cir) beats.push_back(write_beat(AL_RX_W_CIR_OFFSET, c.cir));
  return beats;
}

// ADC words from one source until a cycle, then from another
class SwitchedSource : public Source {
 public:
  SwitchedSource(std::shared_ptr<Source> before, std::shared_ptr<Source> after, int64_t switch_time)
      : before_(std::move(before)), after_(std::move(after)), switch_time_(switch_time) {}
  void word(int64_t time, AdcWord& i, AdcWord& q) override {
    (time < switch_time_ ? before_ : after_)->word(time, i, q);
  }

 private:
  std::shared_ptr<Source> before_;
  std::shared_ptr<Source> after_;
  int64_t switch_time_;
};

// One beacon as a case sends it
struct Shot {
  al::Desc desc;
  Air air;
  int64_t open_to_first = 2 * kSym;
  uint32_t acq = AL_RX_W_ACQ_RESET;
  uint32_t cir = AL_RX_W_CIR_RESET;
  bool write_cir = true;         // false leaves W_CIR as it is
  int preamble_symbols = 0;      // a composed preamble of this length, then the frame
  int status = AL_RX_OK;
  double tolerance = 32.0;
  bool check_arrival = true;     // timestamp against the arrival on the first path
  double path_delay = 0.0;       // delay of the path whose arrival the timestamp must give
  uint64_t payload_seed = 1;
  uint64_t watch_extra = 0;      // cycles past the frame's end before the watch gives up
  size_t cut_chip = SIZE_MAX;    // the air stops at this chip, and the receiver's noise goes on
  std::function<void(Window&)> hook;
};

// What the window did
struct Seen {
  Window w;
  Record r;
  std::shared_ptr<ChannelSource> source;
  std::vector<int8_t> chips;
  int preamble = 0;
  int64_t sample0 = 0;
  double first = 0.0;      // window position of the first preamble chip
  double lock_at = -1.0;   // window position of the cycle before SFD
  int64_t lock = -1;
  int64_t sfd_found = -1;  // cycle in which the SFD was found
  double ts_error = 0.0;
};

double first_chip_time(const ChannelSource& s) {
  const al_channel::Config& c = s.config();
  double earliest = c.paths[0].delay;
  for (const auto& p : c.paths) earliest = std::min(earliest, p.delay);
  return s.to_bench(static_cast<double>(s.t_first()) + c.tau + earliest);
}

// Bench time of the end of a frame's SFD on its earliest path
double sfd_end_time(const ChannelSource& s, int preamble) {
  const al_channel::Config& c = s.config();
  double earliest = c.paths[0].delay;
  for (const auto& p : c.paths) earliest = std::min(earliest, p.delay);
  return s.to_bench(static_cast<double>(s.t_first()) + static_cast<double>(kSymbolUnits) * (preamble + kSfdSymbols) +
                    c.tau + earliest);
}

// Arrival of the RMARKER on a path, on the receiver's clock (the channel's truth moved to the
// composed preamble's length)
double arrival_time(const ChannelSource& s, int preamble, double delay) {
  const al_channel::Config& c = s.config();
  double t_r = static_cast<double>(s.t_first()) + static_cast<double>(kSymbolUnits) * (preamble + kSfdSymbols);
  return s.to_bench(t_r + c.tau + delay);
}

Seen shoot_at(Host& h, const Shot& x, const Placement& p, const char* what) {
  Bench& b = h.bench();
  Seen seen;
  seen.source = source_at(b, x.desc, x.payload_seed, p, x.air);
  seen.preamble = x.desc.preamble_len;
  seen.chips = seen.source->truth().chips;
  seen.source->cut_at_chip(x.cut_chip);
  if (x.preamble_symbols > 0) {
    auto txbuf = payload_bytes(x.payload_seed, 1024);
    Composed c;
    c.desc = x.desc;
    c.preamble_symbols = x.preamble_symbols;
    c.phr_bits = al::phr_bits(x.desc);
    c.phr_chips = 512;
    c.payload_chips = x.desc.sym_len == al::kSym512 ? 512 : 128;
    c.psdu = al::psdu_bytes(x.desc, txbuf.data(), static_cast<uint8_t>(x.payload_seed));
    seen.chips = compose_chips(c);
    seen.preamble = x.preamble_symbols;
    seen.source->replace_chips(seen.chips, seen.source->truth().t_first);
  }
  b.set_source(seen.source);
  seen.sample0 = sample_zero(b, p.t_open);
  seen.first = window_position(seen.sample0, first_chip_time(*seen.source));
  b.note("%s: %s, preamble of %d symbols, first chip at window symbol %.3f, tau %.2f, carrier %.1f ppm, clock %.1f "
         "ppm%s",
         what, mode_name(x.desc), seen.preamble, seen.first, x.air.tau, x.air.carrier_ppm, x.air.clock_ppm,
         x.air.noise ? ", AWGN" : ", clean");
  if (x.air.noise) b.note("%s: Eb/N0 %.1f dB, noise seed %" PRIu64, what, x.air.ebn0_db, x.air.seed);

  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.acq = x.acq;
  c.cir = x.cir;
  if (!x.write_cir) {
    std::vector<Beat> beats = window_writes(c, false);
    b.transfer(beats);
    for (const Beat& beat : beats) {
      if (beat.error) b.fail("%s: write 0x%03x got ERROR", what, beat.addr);
    }
    c.configure = false;
  }
  Window w = h.start(c);
  if (!w.taken) return seen;

  // Watch to the frame's last chip and the record bound after it
  double last_chip = seen.source->to_bench(static_cast<double>(seen.source->t_first()) +
                                           al_channel::kChipUnits * static_cast<double>(seen.chips.size()) +
                                           x.air.tau + kSeparation);
  uint64_t limit = b.cycle_at(last_chip) + kRecordLatencyMax + 4000 + x.watch_extra;
  if (x.hook) h.set_hook(x.hook);
  h.watch(w, limit);
  h.set_hook({});
  Expect e;
  e.status = x.status;
  e.beacon = seen.source;
  e.check_timestamp = false;
  h.finish(w, e, &seen.r);
  seen.w = w;
  if (w.saw(kPhaseSfd)) {
    seen.lock_at = window_position(seen.sample0, static_cast<double>(b.time_of(w.first(kPhaseSfd) - 1)));
    seen.lock = static_cast<int64_t>(std::floor(seen.lock_at));
  }
  if (w.saw(kPhaseData)) seen.sfd_found = static_cast<int64_t>(w.first(kPhaseData)) - 1;

  // Timestamp against the arrival on the chosen path
  if (seen.r.valid && w.saw(kPhaseData)) {
    double expect = arrival_time(*seen.source, seen.preamble, x.path_delay) - static_cast<double>(c.antd);
    int64_t whole = static_cast<int64_t>(std::floor(expect));
    seen.ts_error = static_cast<double>(time_diff(seen.r.ts, wrap(whole))) - (expect - static_cast<double>(whole));
    b.note("%s: timestamp %.2f units from the arrival on the path %.0f units after the first, record first path %d, "
           "peak %d",
           what, seen.ts_error, x.path_delay, seen.r.fp_index, seen.r.peak);
    if (x.check_arrival && x.status == AL_RX_OK && seen.r.status == AL_RX_OK &&
        std::fabs(seen.ts_error) > x.tolerance)
      b.fail("%s: timestamp 0x%010" PRIx64 " is %.2f units from the arrival on the path %.0f units late, more than %.0f",
             what, seen.r.ts, seen.ts_error, x.path_delay, x.tolerance);
  }
  return seen;
}

Seen shoot(Host& h, const Shot& x, const char* what) {
  return shoot_at(h, x, place(h.bench(), x.open_to_first), what);
}

// Lock comes after the verify integration that follows the detecting one
int64_t detect_symbol(const Seen& s, uint32_t acq) {
  int64_t n = (acq & AL_RX_W_ACQ_SYMBOLS_MASK) >> AL_RX_W_ACQ_SYMBOLS_SHIFT;
  int64_t n_v = (acq & AL_RX_W_ACQ_VERIFY_MASK) >> AL_RX_W_ACQ_VERIFY_SHIFT;
  return std::llround(s.lock_at - kLockDelaySymbols) - n - n_v;
}

// ADC sample k of the source's channel, quantised as the ADC presents it
Complex adc_sample(ChannelSource& s, int64_t k) {
  AdcWord i;
  AdcWord q;
  s.word(s.offset() + s.config().adc_start + kSampleUnits * k, i, q);
  return {static_cast<double>(i[0]), static_cast<double>(q[0])};
}

// Sum over preamble symbols [first, end) of one path's bank result at delta samples from its peak,
// each symbol's 127 pulses taken with their sign on the quantised ADC samples, as the bank
// correlates them. Each symbol's result is then derotated by the channel's own carrier at the
// symbol's centre, so this is the window sum that the specification defines with an ideal phase
// loop and grid. The carrier still turns inside a symbol, which costs the bank as much as it costs
// this sum.
Complex window_sum(ChannelSource& s, const std::vector<int8_t>& chips, int first, int end, double delay, int delta) {
  al_channel::Channel& ch = s.channel();
  const al_channel::Config& c = ch.config();
  double rate = c.carrier_ppm * 1e-6 * al_channel::kCarrierCyclesPerUnit;
  Complex sum{0.0, 0.0};
  for (int symbol = std::max(first, 0); symbol < end; symbol++) {
    size_t base = static_cast<size_t>(kChipsPerSymbol) * static_cast<size_t>(symbol);
    if (base + kChipsPerSymbol > chips.size()) break;
    double peak = static_cast<double>(s.t_first()) + al_channel::kChipUnits * static_cast<double>(base) + c.tau +
                  delay + al_channel::kPulsePeakUnits;
    int64_t k0 = std::llround((ch.to_rx(peak) - static_cast<double>(c.adc_start)) / kSampleUnits) + delta;
    Complex r{0.0, 0.0};
    for (int j = 0; j < kChipsPerSymbol; j++) {
      int8_t chip = chips[base + static_cast<size_t>(j)];
      if (chip != 0) r += static_cast<double>(chip) * adc_sample(s, k0 + 2 * j);
    }
    double turns = rate * (ch.true_time(k0 + kChipsPerSymbol) - static_cast<double>(s.t_first()));
    sum += r * std::polar(1.0, -(kTwoPi * (turns - std::floor(turns)) + c.carrier_phase));
  }
  return sum;
}

// Preamble symbol that lies mostly in a window symbol
int preamble_symbol_at(const Seen& s, int64_t window_symbol) {
  return static_cast<int>(std::lround(static_cast<double>(window_symbol) - s.first));
}

// The record's peak magnitude against the window sum of the strongest tap of a single path over
// the symbols from the nominal first raked symbol to the SFD's last, per summed symbol (the last
// 128 of them in a longer sum). The phase loop's reference turns the sum by a constant, which
// moves cmag by up to 3%, and a grid that keeps the path within half a sample loses up to 13%
// against the ideal sum where the path drifts.
void check_peak(Bench& b, Seen& s, const char* what, double low, int64_t lock_to_rake = kLockToRake) {
  if (!s.r.valid || s.r.status != AL_RX_OK || s.lock < 0) return;
  int end = s.preamble + kSfdSymbols;
  int first = std::max(preamble_symbol_at(s, s.lock + lock_to_rake), end - 128);
  double best = 0.0;
  int best_delta = 0;
  Complex sum;
  for (int delta = -1; delta <= 1; delta++) {
    Complex t = window_sum(*s.source, s.chips, first, end, 0.0, delta);
    if (std::abs(t) > best) {
      best = std::abs(t);
      best_delta = delta;
      sum = t;
    }
  }
  int n = end - first;
  double ideal = static_cast<double>(cmag(std::llround(sum.real()), std::llround(sum.imag()))) / n;
  double magnitude = best / n;
  b.note("%s: peak magnitude %d against %.1f of the ideal sum (|S| / n %.1f, tap %+d from the peak sample, about %d "
         "symbols)",
         what, s.r.peak, ideal, magnitude, best_delta, n);
  if (s.r.peak < std::floor(low * 0.97 * magnitude) - 1 || s.r.peak > std::floor(1.01 * magnitude) + 1)
    b.fail("%s: record peak magnitude %d, expected %.0f to %.0f from the summed bank results of the path (%.1f a "
           "symbol)",
           what, s.r.peak, std::floor(low * 0.97 * magnitude) - 1, std::floor(1.01 * magnitude) + 1, magnitude);
}

al::Desc pick(Bench& b, int chips, int burst, int preamble, int psdu, uint8_t sfd, int shape) {
  return beacon(chips, burst, preamble, psdu, static_cast<int>(b.random() % 18), sfd, seed_of(b), shape);
}

void watchdog_for(Bench& b, int64_t symbols) {
  b.set_watchdog(static_cast<uint64_t>((symbols * kSym) / kUnitsPerCycle) * 2 + 400000);
}

// Cases: the SFD limit

// Cycles from the end of the SFD on the air to the cycle that finds it, on a 128-symbol preamble
// with the arrival and the settings of the long window that follows
int64_t decision_latency(Host& h, Shot x) {
  Bench& b = h.bench();
  x.desc.preamble_len = 128;
  x.preamble_symbols = 0;
  x.open_to_first = -40 * kSym + (x.open_to_first % kSym);
  Seen s = shoot(h, x, "latency");
  if (s.sfd_found < 0 || s.r.status != AL_RX_OK) {
    b.fail("the beacon that measures the SFD decision was not received");
    return -1;
  }
  int64_t latency = s.sfd_found - static_cast<int64_t>(word_cycle_of(b, sfd_end_time(*s.source, s.preamble)));
  b.note("the SFD was found %" PRId64 " cycles after the ADC word that ends it", latency);
  return latency;
}

// A preamble longer than any beacon's, from before the window, with its SFD placed so that the
// decision falls just before (found) or just after (late) the window takes sample
// 1016 (d + N + 1,040). N and N_v are not the reset values, so the limit must use the programmed
// N. A found SFD must give a full reception past the limit sample, and a late one SFD_TIMEOUT
// when that sample is taken.
void sfd_limit_edge(Bench& b, bool late) {
  Host h(b);
  h.init();
  watchdog_for(b, 1250);
  const int symbols = 12;
  const int verify = 6;
  const int64_t margin = 20;
  Shot x;
  x.desc = pick(b, 128, 1, kPreambleMax, 12, sfd_of(b), 1);
  x.acq = acq_with(symbols, verify);
  x.air.tau = 8.0 + 48.0 * fraction(b);
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();
  x.open_to_first = -5 * kSym + static_cast<int64_t>(fraction(b) * kSym);
  int64_t latency = decision_latency(h, x);
  if (latency < 0) return;

  // Place the SFD's end so that its decision comes margin cycles before or after the limit word
  Placement p = place(b, 0);
  int64_t sample0 = sample_zero(b, p.t_open);
  int64_t d = 0;
  double limit_time = static_cast<double>(sample0) + kSampleUnits * kSymbolSamples * (d + symbols + kSfdLimitSymbols);
  uint64_t limit_cycle = word_cycle_of(b, limit_time);
  int64_t decision = static_cast<int64_t>(limit_cycle) + (late ? margin : -margin);
  double sfd_end = static_cast<double>(b.time_of(static_cast<uint64_t>(decision - latency)));
  double from_open = sfd_end - static_cast<double>(p.t_open) - x.air.tau;
  int preamble = static_cast<int>(std::floor(from_open / kSym)) + 5 - kSfdSymbols;
  x.open_to_first = static_cast<int64_t>(std::llround(from_open)) - static_cast<int64_t>(preamble + kSfdSymbols) * kSym;
  x.preamble_symbols = preamble;
  p.t_first = p.t_open + x.open_to_first;
  x.status = late ? AL_RX_SFD_TIMEOUT : AL_RX_OK;
  x.watch_extra = 20000;
  b.note("limit sample %" PRId64 " (d = %" PRId64 ", N = %d) in the word of cycle %" PRIu64
         "; SFD planned to end %" PRId64 " cycles before its decision in cycle %" PRId64,
         kSymbolSamples * (d + symbols + kSfdLimitSymbols), d, symbols, limit_cycle, latency, decision);
  Seen s = shoot_at(h, x, p, late ? "SFD after the limit" : "SFD before the limit");
  if (s.lock < 0) {
    b.fail("the preamble was never locked");
    return;
  }

  // Premises: the detecting integration and where the SFD's end fell
  int64_t detected = detect_symbol(s, x.acq);
  uint64_t end_word = word_cycle_of(b, sfd_end_time(*s.source, s.preamble));
  b.note("lock at window symbol %.2f gives d = %" PRId64 ", SFD end at window symbol %.3f in the word of cycle %" PRIu64
         ", %" PRId64 " cycles before the limit word",
         s.lock_at, detected, window_position(s.sample0, sfd_end_time(*s.source, s.preamble)), end_word,
         static_cast<int64_t>(limit_cycle) - static_cast<int64_t>(end_word));
  if (detected != d)
    b.fail("lock at window symbol %.2f gives d = %" PRId64 ", not the %" PRId64 " the case is built on", s.lock_at,
           detected, d);
  if (std::llabs(static_cast<int64_t>(end_word) + latency - decision) > 2)
    b.fail("the SFD ends in the word of cycle %" PRIu64 ", not %" PRId64 " as planned", end_word, decision - latency);

  if (late) {
    // The window ends when it takes the limit sample, with the front's few cycles of latency
    b.note("window ended in cycle %" PRIu64 ", %" PRId64 " cycles after the limit word", s.w.c_e,
           static_cast<int64_t>(s.w.c_e) - static_cast<int64_t>(limit_cycle));
    if (s.w.saw(kPhaseData)) b.fail("the SFD was found in cycle %" PRId64 ", after the limit word in cycle %" PRIu64,
                                    s.sfd_found, limit_cycle);
    if (s.w.c_e < limit_cycle || s.w.c_e > limit_cycle + 64)
      b.fail("SFD_TIMEOUT in cycle %" PRIu64 ", expected %" PRIu64 " to %" PRIu64, s.w.c_e, limit_cycle,
             limit_cycle + 64);
    return;
  }
  if (s.sfd_found < 0) {
    b.fail("the SFD was not found; the window ended in cycle %" PRIu64 ", %" PRId64 " cycles from the limit word",
           s.w.c_e, static_cast<int64_t>(s.w.c_e) - static_cast<int64_t>(limit_cycle));
    return;
  }
  b.note("SFD found in cycle %" PRId64 ", %" PRId64 " cycles before the limit word", s.sfd_found,
         static_cast<int64_t>(limit_cycle) - s.sfd_found);
  if (s.sfd_found >= static_cast<int64_t>(limit_cycle))
    b.fail("premise: the SFD was found in cycle %" PRId64 ", not before the limit word in cycle %" PRIu64, s.sfd_found,
           limit_cycle);
  check_peak(b, s, "SFD before the limit", 0.95);
}

// Cases: weight reloads

// The SFD's last symbol on five consecutive counts of the window sum around a reload (32, 64 or
// 128 raked symbols), so that it falls on the symbol before the reload, on the reload itself, where
// the final decision meets the reload, and on the symbol after it
void reload_edge(Bench& b, int64_t count) {
  Host h(b);
  h.init();
  int preamble = count <= 64 ? 128 : 256;
  watchdog_for(b, 5 * (kAcqSymbols + kVerifySymbols + kLockToRake + count + 40));
  int wrong_lock = 0;
  for (int64_t offset = -2; offset <= 2; offset++) {
    Shot x;
    x.desc = pick(b, 128, static_cast<int>(offset & 1), preamble, 8, sfd_of(b), static_cast<int>((offset + 2) % 2));
    x.air.tau = 64.0 * fraction(b);
    x.air.carrier_ppm = offset == 0 ? 0.0 : 40.0 * (2.0 * fraction(b) - 1.0);
    x.air.clock_ppm = x.air.carrier_ppm;
    x.air.carrier_phase = kTwoPi * fraction(b);
    x.payload_seed = b.random();

    // The SFD's last symbol mostly inside the window symbol that brings the count to count + offset
    int64_t lock = kAcqSymbols + kVerifySymbols;
    int64_t last = lock + kLockToRake + count + offset - 1;
    double first_at = static_cast<double>(last) + 0.6 - (preamble + kSfdSymbols);
    x.open_to_first = static_cast<int64_t>(std::llround(first_at * kSym));
    char what[64];
    std::snprintf(what, sizeof what, "count %" PRId64 "%+" PRId64, count, offset);
    b.note("%s: SFD's last symbol in window symbol %" PRId64 ", nominally raked symbol %" PRId64, what, last,
           count + offset);
    Seen s = shoot(h, x, what);
    if (s.lock != lock) {
      wrong_lock++;
      b.fail("%s: lock in window symbol %" PRId64 ", not %" PRId64 ", so the counts are not where planned", what,
             s.lock, lock);
    }
    check_peak(b, s, what, offset == 0 ? 0.95 : 0.85);
  }
  h.figures().print("reloads");
  if (h.figures().received != 5) b.fail("%d of 5 beacons received", h.figures().received);
}

// Cases: the noise multiple of W_CIR

struct NoiseView {
  double first = 0.0;    // first path over the floor
  double later = 0.0;    // later path over the floor
  double noise = 0.0;    // largest noise tap before the first path over the floor
  int summed = 0;
};

// The two paths and the noise taps before them in the ideal window sum, over the mean magnitude of
// a noise tap of that sum
NoiseView noise_view(Bench& b, Seen& s, const char* what) {
  NoiseView v;
  int first = preamble_symbol_at(s, s.lock + kLockToRake);
  int end = s.preamble + kSfdSymbols;
  v.summed = end - first;
  const al_channel::Truth& t = s.source->truth();
  double sigma2 = t.n0 * t.gain * t.gain + 2.0 / 12.0;
  double floor = std::sqrt(kTwoPi / 2.0 * v.summed * 127.0 * sigma2) / 2.0;
  auto peak = [&](double delay) {
    double m = 0.0;
    for (int delta = -1; delta <= 1; delta++)
      m = std::max(m, std::abs(window_sum(*s.source, s.chips, first, end, delay, delta)));
    return m;
  };
  v.first = peak(0.0) / floor;
  v.later = peak(kSeparation) / floor;
  double mean = 0.0;
  for (int delta = -27; delta <= -7; delta++) {
    double m = std::abs(window_sum(*s.source, s.chips, first, end, 0.0, delta)) / floor;
    v.noise = std::max(v.noise, m);
    mean += m / 21.0;
  }
  b.note("%s: over %d symbols, first path %.2f, later path %.2f, largest noise tap %.2f times the floor (noise taps "
         "average %.2f)",
         what, v.summed, v.first, v.later, v.noise, mean);
  return v;
}

// The path that the first-path rule must take, as the delay of that path, or -1 where the sums lie
// too near a threshold to tell
double expected_path(Bench& b, const NoiseView& v, int fp, int noise, const char* what) {
  double multiple = noise / 16.0;
  double fraction = fp / 256.0;
  double bar = std::max(multiple, fraction * v.later);
  auto clear = [](double value, double threshold) {
    return value >= 1.2 * threshold || value <= threshold / 1.2;
  };
  bool ok = clear(v.first, bar) && clear(v.later, multiple) && v.noise <= bar / 1.2 && v.first <= v.later;
  if (!ok) {
    b.fail("%s: premise: first path %.2f, later %.2f and noise %.2f times the floor lie within 20%% of the thresholds "
           "%.2f (fraction) and %.2f (multiple)",
           what, v.first, v.later, v.noise, fraction * v.later, multiple);
    return -1.0;
  }
  if (v.first >= bar) return 0.0;
  return kSeparation;
}

// The first path's share of the later one: near 12 times the floor under a multiple of 15.94,
// between that and 7.94, so that a multiple that lost its top bit would take it, and also near
// 12 times the floor under smaller multiples
double first_share(uint32_t cir) {
  int noise = static_cast<int>((cir & AL_RX_W_CIR_NOISE_MASK) >> AL_RX_W_CIR_NOISE_SHIFT);
  return noise > 0x80 ? 0.50 : 0.48;
}

Shot two_path(Bench& b, uint32_t cir, double share) {
  Shot x;
  x.desc = pick(b, 128, 1, 128, 12, sfd_of(b), 1);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = 20.0 * (2.0 * fraction(b) - 1.0);
  x.air.clock_ppm = x.air.carrier_ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  double angle = kTwoPi * fraction(b);
  x.air.paths = {al_channel::Path{0.0, std::polar(share, angle)}, al_channel::Path{kSeparation, {1.0, 0.0}}};
  x.air.noise = true;
  x.air.ebn0_db = kNoiseCaseEbn0;
  x.air.seed = b.random();
  x.payload_seed = b.random();
  // Open the window inside the preamble so that about 20 symbols are summed to the SFD's end
  double sfd_end = static_cast<double>(kAcqSymbols + kVerifySymbols + kLockToRake + 20) - 0.4 + 0.3 * fraction(b);
  x.open_to_first = static_cast<int64_t>(std::llround((sfd_end - x.desc.preamble_len - kSfdSymbols) * kSym));
  x.cir = cir;
  x.check_arrival = false;
  return x;
}

// Check a two-path window against the path the rule must take
void judge_two_path(Bench& b, Seen& s, int cir, const char* what) {
  if (s.lock < 0 || !s.r.valid) {
    b.fail("%s: no record with the SFD found", what);
    return;
  }
  int fp = static_cast<int>((cir & AL_RX_W_CIR_FP_MASK) >> AL_RX_W_CIR_FP_SHIFT);
  int noise = static_cast<int>((cir & AL_RX_W_CIR_NOISE_MASK) >> AL_RX_W_CIR_NOISE_SHIFT);
  NoiseView v = noise_view(b, s, what);
  double path = expected_path(b, v, fp, noise, what);
  if (path < 0.0) return;
  double expect = arrival_time(*s.source, s.preamble, path);
  double other = arrival_time(*s.source, s.preamble, kSeparation - path);
  auto error_to = [&](double time) {
    int64_t whole = static_cast<int64_t>(std::floor(time));
    return static_cast<double>(time_diff(s.r.ts, wrap(whole))) - (time - static_cast<double>(whole));
  };
  double error = error_to(expect);
  b.note("%s: NOISE %d/16 and FP %d/256 must take the %s path; the timestamp is %.1f units from it and %.1f from the "
         "other",
         what, noise, fp, path == 0.0 ? "first" : "later", error, error_to(other));
  if (s.r.status != AL_RX_OK) b.fail("%s: record status %s, expected OK", what, status_name(s.r.status));
  if (std::fabs(error) > 64.0)
    b.fail("%s: timestamp %.1f units from the arrival on the %s path that NOISE %d and FP %d must take", what, error,
           path == 0.0 ? "first" : "later", noise, fp);
}

// NOISE at 0 (the fraction alone decides), at 0x80 (8 times the floor) and at 0xFF (15.94 times)
// on two paths, and 0xFF on a clean single path, which must still be found
void noise_extremes(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 4 * 180);
  for (int noise : {0x00, 0x80, 0xFF}) {
    uint32_t cir = cir_with(kNoiseCaseFraction, noise);
    Shot x = two_path(b, cir, first_share(cir));
    char what[32];
    std::snprintf(what, sizeof what, "NOISE 0x%02x", noise);
    Seen s = shoot(h, x, what);
    judge_two_path(b, s, cir, what);
  }

  // Clean single path at the largest multiple, at 0 ppm so that the peak is exact
  Shot x;
  x.desc = pick(b, 128, 0, 128, 12, sfd_of(b), 0);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();
  x.cir = cir_with(0x80, 0xFF);
  Seen s = shoot(h, x, "NOISE 0xff clean");
  check_peak(b, s, "NOISE 0xff clean", 0.95);
  if (s.r.status != AL_RX_OK) b.fail("clean beacon with NOISE 0xff not received");
}

// W_CIR written while a window is open: each window keeps the NOISE it started with, and the
// next one takes the written value
void noise_written_open(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 3 * 180);
  const uint32_t high = cir_with(kNoiseCaseFraction, 0xFF);
  const uint32_t low = cir_with(kNoiseCaseFraction, 0x80);
  struct Step {
    uint32_t start;  // W_CIR at the start, or 0 to leave it as written
    uint32_t taken;  // W_CIR the window must use
    uint32_t write;  // W_CIR written after lock
  };
  const Step steps[] = {{high, high, low}, {0, low, high}, {0, high, low}};
  int index = 0;
  for (const Step& step : steps) {
    Shot x = two_path(b, step.start, first_share(step.taken));
    x.write_cir = step.start != 0;
    bool written = false;
    x.hook = [&](Window& now) {
      if (!written && now.phase_now == kPhaseSfd) {
        written = true;
        h.inject(write_beat(AL_RX_W_CIR_OFFSET, step.write), [&b](const Beat& done) {
          if (done.error) b.fail("W_CIR write during the window got ERROR");
        });
        h.inject(read_beat(AL_RX_W_CIR_OFFSET), [&b, &step](const Beat& done) {
          if (done.rdata != step.write)
            b.fail("W_CIR reads 0x%08x after the write of 0x%08x during the window", done.rdata, step.write);
        });
      }
    };
    char what[48];
    std::snprintf(what, sizeof what, "window %d", index++);
    b.note("%s: W_CIR 0x%08x taken at the start, 0x%08x written in SFD", what, step.taken, step.write);
    Seen s = shoot(h, x, what);
    if (!written) b.fail("%s: the window never reached SFD, so W_CIR was not written", what);
    judge_two_path(b, s, step.taken, what);
  }
}

// Two clean paths, the first at 0.6 of the later one, and the path that the first-path rule must
// take given by a final fraction and the separation
void two_clean_paths(Host& h, double separation, int fp, double ppm, bool first_expected, const char* what) {
  Bench& b = h.bench();
  Shot x;
  x.desc = pick(b, 128, 1, 128, 10, sfd_of(b), 1);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.air.paths = {al_channel::Path{0.0, std::polar(0.6, kTwoPi * fraction(b))},
                 al_channel::Path{separation, {1.0, 0.0}}};
  x.payload_seed = b.random();
  x.open_to_first = static_cast<int64_t>((1.0 + 3.0 * fraction(b)) * kSym);
  x.cir = cir_with(fp, 0x30);
  x.path_delay = first_expected ? 0.0 : separation;
  b.note("%s: first path 0.6 of the later one, %.0f units (%.1f samples) before it, FP %d/256, the %s path expected",
         what, separation, separation / kSampleUnits, fp, first_expected ? "first" : "later");
  Seen s = shoot(h, x, what);
  if (s.r.status != AL_RX_OK) b.fail("%s: beacon not received", what);
  if (first_expected && ppm == 0.0) check_peak(b, s, what, 0.95);
}

// The first path 27 samples before the strongest, the farthest that the window placement searches,
// at 0 ppm and at 40 ppm, where the path has drifted by the end of the first estimate
void first_path_27(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 2 * 170);
  two_clean_paths(h, 27.0 * kSampleUnits, 0x80, 0.0, true, "27 samples");
  two_clean_paths(h, 27.0 * kSampleUnits, 0x80, 40.0, true, "27 samples, 40 ppm");
}

// FP at 0xFF: only the strongest tap reaches 255/256 of itself, so the first path at 0.6 must be
// passed over for the later one. The placement takes half the fraction and keeps both paths in
// the window.
void fp_full(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 2 * 170);
  two_clean_paths(h, 10.0 * kSampleUnits, 0xFF, 0.0, false, "FP 0xff");
  two_clean_paths(h, 10.0 * kSampleUnits, 0x80, 0.0, true, "FP 0x80");
}

// Cases: a stop in the cycle that finds the SFD

// A reference window finds the SFD some cycles after its start. The same beacon and window are
// then sent twice more from a cycle of the same parity, so that the receiver repeats them cycle
// for cycle, with a stop applied in the cycle that finds the SFD and in the cycle before. A value
// found in the cycle that ends the window is still recorded, so the first ABORTED record carries
// the timestamp, first path, peak and carrier offset, and the second carries none.
void stop_at_sfd(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 3 * 170);
  Shot x;
  x.desc = pick(b, 128, 1, 128, 10, sfd_of(b), 1);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = 20.0;
  x.air.clock_ppm = 20.0;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();
  x.open_to_first = 2 * kSym;
  if (b.cycle() % 2) b.idle(1);
  Seen reference = shoot(h, x, "reference");
  if (reference.sfd_found < 0 || reference.r.status != AL_RX_OK) {
    b.fail("the reference beacon was not received");
    return;
  }
  int64_t found = reference.sfd_found - static_cast<int64_t>(reference.w.c_d);
  int64_t lock = static_cast<int64_t>(reference.w.first(kPhaseSfd)) - static_cast<int64_t>(reference.w.c_d);
  b.note("reference: lock %" PRId64 " and SFD %" PRId64 " cycles after the start's data phase", lock, found);

  for (int64_t early : {0, 1}) {
    char what[48];
    std::snprintf(what, sizeof what, "stop applied %" PRId64 " cycles before the SFD", early);
    bool sent = false;
    uint64_t data_phase = 0;
    Shot y = x;
    y.status = AL_RX_ABORTED;
    y.hook = [&](Window& now) {
      if (!sent && b.cycle() + 2 + static_cast<uint64_t>(early) == now.c_d + static_cast<uint64_t>(found)) {
        sent = true;
        h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP), [&](const Beat& done) {
          if (done.error) b.fail("RX_STOP got ERROR");
          data_phase = done.data_cycle;
        });
      }
    };
    if (b.cycle() % 2) b.idle(1);
    Seen s = shoot(h, y, what);

    // Premises: the window repeats the reference, and the stop is applied where planned
    int64_t seen_lock =
        s.w.saw(kPhaseSfd) ? static_cast<int64_t>(s.w.first(kPhaseSfd)) - static_cast<int64_t>(s.w.c_d) : -1;
    uint64_t applied = data_phase + 1;
    b.note("%s: lock %" PRId64 " cycles after the start, stop applied %" PRId64 " cycles after it, window ended %" PRId64
           " cycles after it",
           what, seen_lock, static_cast<int64_t>(applied - s.w.c_d), static_cast<int64_t>(s.w.c_e - s.w.c_d));
    if (!sent || seen_lock != lock)
      b.fail("%s: premise: the window does not repeat the reference (lock %" PRId64 " against %" PRId64 ")", what,
             seen_lock, lock);
    if (static_cast<int64_t>(applied - s.w.c_d) != found - early)
      b.fail("%s: premise: stop applied %" PRId64 " cycles after the start, planned %" PRId64, what,
             static_cast<int64_t>(applied - s.w.c_d), found - early);
    if (s.w.c_e != applied) b.fail("%s: window ended in cycle %" PRIu64 ", the stop applied in %" PRIu64, what, s.w.c_e,
                                   applied);
    if (s.w.saw(kPhaseData)) b.fail("%s: DATA seen after the stop", what);

    // The record's SFD fields
    const Record& r = s.r;
    b.note("%s: record %s, timestamp 0x%010" PRIx64 ", first path %d, peak %d, CFO %d (reference 0x%010" PRIx64
           ", %d, %d, %d)",
           what, status_name(r.status), r.ts, r.fp_index, r.peak, r.cfo, reference.r.ts, reference.r.fp_index,
           reference.r.peak, reference.r.cfo);
    if (early == 1) {
      if (r.ts != 0 || r.words[3] != 0 || r.cfo != 0)
        b.fail("%s: ABORTED record carries SFD fields although the window ended before the SFD", what);
      continue;
    }
    double expect = arrival_time(*s.source, s.preamble, 0.0);
    int64_t whole = static_cast<int64_t>(std::floor(expect));
    double error = static_cast<double>(time_diff(r.ts, wrap(whole))) - (expect - static_cast<double>(whole));
    if (std::fabs(error) > 32.0)
      b.fail("%s: ABORTED record's timestamp is %.1f units from the arrival; the SFD found in the ending cycle must be "
             "recorded",
             what, error);
    if (r.fp_index != reference.r.fp_index || r.peak != reference.r.peak || r.cfo != reference.r.cfo)
      b.fail("%s: ABORTED record's first path %d, peak %d and CFO %d differ from the reference's %d, %d and %d", what,
             r.fp_index, r.peak, r.cfo, reference.r.fp_index, reference.r.peak, reference.r.cfo);
  }
}

// Cases: estimate and acquisition lengths at their limits

// One clean beacon with W_CIR.SYMBOLS (E) and W_ACQ's N and N_v as given
void settings_beacon(Host& h, int estimate, int symbols, int verify, double ppm, int preamble, const char* what) {
  Bench& b = h.bench();
  Shot x;
  x.desc = pick(b, 128, preamble > 128 ? 0 : 1, preamble, 10, sfd_of(b), preamble > 128 ? 0 : 1);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();
  x.open_to_first = static_cast<int64_t>((1.0 + 3.0 * fraction(b)) * kSym);
  x.acq = acq_with(symbols, verify);
  x.cir = (AL_RX_W_CIR_RESET & ~AL_RX_W_CIR_SYMBOLS_MASK) | static_cast<uint32_t>(estimate);
  b.note("%s: E = %d, N = %d, N_v = %d, %.0f ppm", what, estimate, symbols, verify, ppm);
  Seen s = shoot(h, x, what);
  if (s.r.status != AL_RX_OK) b.fail("%s: beacon not received", what);
  check_peak(b, s, what, ppm == 0.0 ? 0.95 : 0.85, 1 + 9 + estimate + 1);
}

// E at 1 and 63, the limits of W_CIR.SYMBOLS, at both offset limits
void estimate_extremes(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 170 + 300);
  settings_beacon(h, 1, 24, 8, -40.0, 128, "E 1");
  settings_beacon(h, 63, 24, 8, 40.0, 256, "E 63");
}

// N and N_v at 1, so that lock comes two symbols into the preamble, at 0 ppm and at +40 ppm
void acquisition_one(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 2 * 170);
  settings_beacon(h, 16, 1, 1, 0.0, 128, "N 1");
  settings_beacon(h, 16, 1, 1, 40.0, 128, "N 1, 40 ppm");
}

// Cases: reset and stop in the window sum

// A long preamble whose window is locked and summing, then a beacon whose window sums about 10
// symbols to its SFD's end. A window sum, count or offset sum left over from the first window would
// move the second's peak magnitude and timestamp.
struct Late {
  Shot shot;
  Placement p;
  WindowConfig c;
  std::shared_ptr<ChannelSource> source;
};

Late late_beacon(Bench& b, int64_t t_open) {
  Late l;
  l.shot.desc = pick(b, 128, 1, 128, 10, sfd_of(b), 1);
  l.shot.air.tau = 64.0 * fraction(b);
  l.shot.air.carrier_phase = kTwoPi * fraction(b);
  l.shot.payload_seed = b.random();
  int64_t raked = 10;
  double sfd_at = static_cast<double>(kAcqSymbols + kVerifySymbols + kLockToRake + raked - kSfdSymbols) - 0.3;
  l.shot.open_to_first = static_cast<int64_t>(std::llround((sfd_at - l.shot.desc.preamble_len) * kSym));
  l.p.t_open = t_open;
  l.p.t_first = t_open + l.shot.open_to_first;
  l.source = source_at(b, l.shot.desc, l.shot.payload_seed, l.p, l.shot.air);
  l.c = window_at(l.shot.desc, l.p, l.shot.open_to_first);
  return l;
}

// The second window: record, timestamp and peak
void judge_late(Host& h, Window& w, Late& l, const char* what) {
  Bench& b = h.bench();
  h.watch(w, end_limit(b, *l.source));
  Expect e;
  e.beacon = l.source;
  Record r;
  h.finish(w, e, &r);
  Seen s;
  s.w = w;
  s.r = r;
  s.source = l.source;
  s.chips = l.source->truth().chips;
  s.preamble = l.shot.desc.preamble_len;
  s.sample0 = sample_zero(b, l.p.t_open);
  s.first = window_position(s.sample0, first_chip_time(*l.source));
  if (w.saw(kPhaseSfd)) {
    s.lock_at = window_position(s.sample0, static_cast<double>(b.time_of(w.first(kPhaseSfd) - 1)));
    s.lock = static_cast<int64_t>(std::floor(s.lock_at));
    b.note("%s: lock in window symbol %" PRId64 ", about %.1f raked symbols to the SFD's end", what, s.lock,
           s.first + s.preamble + kSfdSymbols - static_cast<double>(s.lock + kLockToRake));
  }
  check_peak(b, s, what, 0.95);
  if (r.status != AL_RX_OK) b.fail("%s: beacon not received", what);
}

// The first window runs until its sum holds about 45 symbols, between the reloads at 32 and 64
Window summing_window(Host& h, std::shared_ptr<ChannelSource>* out, uint64_t* at) {
  Bench& b = h.bench();
  Shot x;
  x.desc = pick(b, 512, 0, 512, 20, sfd_of(b), 0);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = 30.0;
  x.air.clock_ppm = 30.0;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.open_to_first = -100 * kSym;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, b.random(), p, x.air);
  b.set_source(source);
  Window w = h.start(window_at(x.desc, p, x.open_to_first));
  int64_t sample0 = sample_zero(b, p.t_open);
  int64_t symbol = kAcqSymbols + kVerifySymbols + kLockToRake + 45;
  *at = b.cycle_at(static_cast<double>(sample0 + kSampleUnits * kSymbolSamples * symbol));
  *out = source;
  b.note("first window: %s, opened 100 symbols into a 512-symbol preamble, to be cut at window symbol %" PRId64
         " (cycle %" PRIu64 ")",
         mode_name(x.desc), symbol, *at);
  return w;
}

// Reset with about 45 symbols in the window sum. The W_PHY write has its address phase in the
// last reset cycle and the W_SCRAMBLER write in the first cycle after it; the rest of a valid
// configuration, the interrupt enable and the start follow back to back.
void reset_window_sum(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 400);
  std::shared_ptr<ChannelSource> first;
  uint64_t cut = 0;
  Window w = summing_window(h, &first, &cut);
  h.watch(w, cut + 100000, [&](const Window&) { return b.cycle() >= cut; });
  if (w.phase_now != kPhaseSfd) {
    b.fail("first window in %s at the reset, expected SFD", phase_name(w.phase_now));
    return;
  }

  // The second beacon is on the air from the reset on
  int64_t t_open = b.now() + 2000 * kUnitsPerCycle;
  Late l = late_beacon(b, t_open);
  b.set_source(std::make_shared<SwitchedSource>(first, l.source, b.now()));
  l.c.lead = kLead;
  std::vector<Beat> beats = window_writes(l.c, true);
  std::rotate(beats.begin(), beats.begin() + 3, beats.begin() + 5);  // W_PHY, W_SCRAMBLER first
  beats.push_back(write_beat(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE));
  beats.push_back(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | AL_RX_CTRL_AT_TIME));
  beats.push_back(read_beat(AL_RX_STATUS_OFFSET));
  b.note("reset in SFD with the window sum running, window started in cycle %" PRIu64, w.c_d);
  b.reset_with_transfers(4, beats);
  h.reset_model();
  h.forget(w.buffer, 20);
  if (beats[0].addr != AL_RX_W_PHY_OFFSET || beats[1].addr != AL_RX_W_SCRAMBLER_OFFSET)
    b.fail("bench: the configuration writes are not in the planned order");
  if (beats[1].addr_cycle != b.reset_end())
    b.fail("the W_SCRAMBLER write has its address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64,
           beats[1].addr_cycle, b.reset_end());
  for (const Beat& beat : beats) {
    if (beat.error) b.fail("access 0x%03x after the reset got ERROR", beat.addr);
  }
  const Beat& start = beats[beats.size() - 2];
  b.note("reset ended with cycle %" PRIu64 ", start's data phase in cycle %" PRIu64, b.reset_end(), start.data_cycle);
  Window second = h.adopt(l.c, start.data_cycle, 0);
  judge_late(h, second, l, "after reset");
}

// RX_STOP with about 45 symbols in the window sum, and the next start in the cycle that writes
// the ABORTED record (c_e + 1), which must take the other buffer
void stop_window_sum(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 400);
  std::shared_ptr<ChannelSource> first;
  uint64_t cut = 0;
  Window w = summing_window(h, &first, &cut);
  int64_t t_open = b.time_of(cut) + 2000 * kUnitsPerCycle;
  Late l = late_beacon(b, t_open);
  l.c.lead = kLead;
  b.set_source(std::make_shared<SwitchedSource>(first, l.source, b.time_of(cut)));

  // The second window's registers while the first sums, then stop, one read and start
  bool configured = false;
  bool sent = false;
  uint64_t stop_data = 0;
  uint64_t start_data = 0;
  bool start_error = false;
  h.set_hook([&](Window& now) {
    if (!configured && now.phase_now == kPhaseSfd) {
      configured = true;
      for (const Beat& beat : window_writes(l.c, true)) {
        h.inject(beat, [&b](const Beat& done) {
          if (done.error) b.fail("configuration write 0x%03x during the window got ERROR", done.addr);
        });
      }
    }
    if (configured && !sent && b.cycle() >= cut) {
      sent = true;
      h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP), [&](const Beat& done) {
        if (done.error) b.fail("RX_STOP got ERROR");
        stop_data = done.data_cycle;
      });
      // Keep the read between the two as one of the window's STATUS samples
      h.inject(read_beat(AL_RX_STATUS_OFFSET), [&w](const Beat& done) {
        w.status.push_back({done.data_cycle, done.rdata});
        w.phase_now = static_cast<int>(done.rdata & AL_RX_STATUS_PHASE_MASK);
        w.sample_cycle = done.data_cycle;
      });
      h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | AL_RX_CTRL_AT_TIME), [&](const Beat& done) {
        start_error = done.error;
        start_data = done.data_cycle;
      });
    }
  });
  h.watch(w, cut + 100000);
  h.set_hook({});
  if (!sent) {
    b.fail("the first window ended before the stop");
    return;
  }
  Expect e;
  e.status = AL_RX_ABORTED;
  e.beacon = first;
  h.finish(w, e);
  b.note("stop's data phase in cycle %" PRIu64 ", window ended in %" PRIu64 ", next start's data phase in %" PRIu64,
         stop_data, w.c_e, start_data);
  if (w.c_e != stop_data + 1)
    b.fail("stop with data phase %" PRIu64 " ended the window in %" PRIu64 ", expected %" PRIu64, stop_data, w.c_e,
           stop_data + 1);
  if (start_data != w.c_e + 1) b.fail("premise: the start's data phase %" PRIu64 " is not c_e + 1", start_data);
  if (start_error) {
    b.fail("start in the record write cycle of the ABORTED window refused, ERROR 0x%02x", h.read_error(true));
    return;
  }
  Window second = h.adopt(l.c, start_data, 1);
  judge_late(h, second, l, "after stop");
}

// Cases: the timestamp in a clean channel

// A 1,024-symbol preamble at the offset limits, with the carrier and clock offsets from one crystal
// or opposed, so that the timing loop's drift starts wrong and the window sum holds the path off
// its tap while the loop converges. The interface specification's clean-channel timestamp lies
// within half an ADC sample of the arrival.
void half_sample_1024(Bench& b, double carrier, double clock) {
  Host h(b);
  h.init();
  watchdog_for(b, 1100);
  Shot x;
  x.desc = pick(b, 128, clock > 0 ? 1 : 0, kPreambleMax, 10, sfd_of(b), clock > 0 ? 1 : 0);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = carrier;
  x.air.clock_ppm = clock;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();
  x.open_to_first = static_cast<int64_t>((1.0 + 3.0 * fraction(b)) * kSym);
  x.tolerance = kSampleUnits / 2.0;
  double drift = clock * 1e-6 * kSymbolSamples * x.desc.preamble_len;
  b.note("carrier %.0f ppm and clock %.0f ppm move the path %.1f samples over the preamble", carrier, clock, drift);
  Seen s = shoot(h, x, "1,024 symbols");
  if (s.r.status != AL_RX_OK) b.fail("beacon not received");
  check_peak(b, s, "1,024 symbols", 0.85);
}

// Cases: the lost preamble

// The first rake symbol follows lock by the specification's budget, within a symbol either way
constexpr double kRakeAfterLockMin = kLockToRake - 1;
constexpr double kRakeAfterLockMax = kLockToRake + 1 + 20.0 / kSymbolSamples;

// After the cut the rake output holds receiver noise alone, far below half the first block's
// sum at 12 dB and above. The block that holds the cut, or else the next one, falls below half the first
// block, and the 16th symbol of that block ends at most 32 symbols after the cut. One symbol more
// covers the symbol that straddles the cut and one the decision that follows it.
constexpr double kLostWithinSymbols = 2 * 16 + 2;

// A beacon at ebn0_db whose air stops after a count of raked symbols, planned from the nominal
// lock of a preamble that starts in window symbol 1. The window must end SFD_TIMEOUT within
// kLostWithinSymbols of the cut, long before the SFD limit, and leave no other record.
void lost_after_cut(Bench& b, int preamble, int64_t raked, int64_t reloads_before, double ebn0_db) {
  Host h(b);
  h.init();
  watchdog_for(b, preamble + kAcqSymbols + kSfdLimitSymbols + 300);
  Shot x;
  x.desc = pick(b, 512, 1, preamble, 20, sfd_of(b), static_cast<int>(b.random() % 2));
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = 20.0 * (2.0 * fraction(b) - 1.0);
  x.air.clock_ppm = x.air.carrier_ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.air.noise = true;
  x.air.ebn0_db = ebn0_db;
  x.air.seed = b.random();
  x.payload_seed = b.random();
  x.status = AL_RX_SFD_TIMEOUT;
  x.open_to_first = static_cast<int64_t>((1.2 + 0.6 * fraction(b)) * kSym);

  // Watch past the SFD limit, so that a window that runs on shows its record
  x.watch_extra = static_cast<uint64_t>((kAcqSymbols + kSfdLimitSymbols + 40) * kSym / kUnitsPerCycle);

  // Cut at a preamble symbol's first chip, raked symbol raked of the nominal rake start
  double first = static_cast<double>(x.open_to_first) / kSym;
  int64_t lock = kAcqSymbols + kVerifySymbols;
  double planned = static_cast<double>(lock + kLockToRake + raked);
  int cut_symbol = static_cast<int>(std::ceil(planned - first));
  x.cut_chip = static_cast<size_t>(kChipsPerSymbol) * static_cast<size_t>(cut_symbol);
  b.note("air cut at preamble symbol %d of %d, nominally raked symbol %" PRId64 " after %" PRId64 " reloads",
         cut_symbol, preamble, raked, reloads_before);

  Seen s = shoot(h, x, "cut");
  const al_channel::Config& c = s.source->config();
  double cut_time = s.source->to_bench(static_cast<double>(s.source->t_first()) +
                                       al_channel::kChipUnits * static_cast<double>(x.cut_chip) + c.tau);
  double cut_at = window_position(s.sample0, cut_time);
  if (s.lock < 0) {
    b.fail("the preamble was never locked");
    return;
  }

  // Premises: the cut after the first block and the reloads asked for, before the next reload
  std::vector<int64_t> counts = {0, 32, 64, 128, 192, 256, 320};
  int64_t after = counts[static_cast<size_t>(reloads_before)];
  int64_t next = counts[static_cast<size_t>(reloads_before) + 1];
  double earliest = s.lock_at + kRakeAfterLockMax + std::max<int64_t>(after, 16);
  double latest = s.lock_at + kRakeAfterLockMin + next;
  b.note("lock at window symbol %.2f, cut at window symbol %.2f, which must lie between %.2f and %.2f", s.lock_at,
         cut_at, earliest, latest);
  if (cut_at < earliest || cut_at > latest)
    b.fail("premise: the cut at window symbol %.2f lies outside %.2f to %.2f for lock at %.2f", cut_at, earliest,
           latest, s.lock_at);

  // The record and when the window ended, against the cut
  if (!s.w.ended) return;
  double end_at = window_position(s.sample0, static_cast<double>(b.time_of(s.w.c_e)));
  int64_t limit = kAcqSymbols + kSfdLimitSymbols;
  b.note("window ended %s in cycle %" PRIu64 ", window symbol %.2f, %.2f symbols after the cut (bound %.0f, SFD "
         "limit at window symbol %" PRId64 " for d = 0)",
         status_name(s.r.status), s.w.c_e, end_at, end_at - cut_at, kLostWithinSymbols, limit);
  if (s.w.saw(kPhaseData)) b.fail("the SFD was found in cycle %" PRIu64 " after the air was cut", s.w.first(kPhaseData));
  if (end_at < cut_at)
    b.fail("the window ended %.2f symbols before the cut", cut_at - end_at);
  if (end_at - cut_at > kLostWithinSymbols)
    b.fail("%s %.2f symbols after the cut, expected SFD_TIMEOUT within %.0f", status_name(s.r.status),
           end_at - cut_at, kLostWithinSymbols);

  // No record after the window's own
  b.idle(static_cast<uint64_t>(64 * kSym / kUnitsPerCycle));
  uint32_t count = b.expect_read(AL_RX_REC_COUNT_OFFSET, false, "REC_COUNT") & AL_RX_REC_COUNT_MASK;
  uint32_t irq = b.expect_read(AL_RX_IRQ_STATUS_OFFSET, false, "IRQ_STATUS");
  uint32_t phase = b.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS") & AL_RX_STATUS_PHASE_MASK;
  if (count != 0 || (irq & AL_RX_IRQ_DONE) || phase != kPhaseIdle)
    b.fail("64 symbols after the record: REC_COUNT %u, IRQ_STATUS 0x%x, PHASE %s", count, irq,
           phase_name(static_cast<int>(phase)));
}

}  // namespace

void add_edge_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers) {
    list.push_back({name, std::move(run), covers, 0});
  };
  add("edge_sfd_limit_found", [](Bench& b) { sfd_limit_edge(b, false); }, "row 20");
  add("edge_sfd_limit_late", [](Bench& b) { sfd_limit_edge(b, true); }, "row 20");
  add("edge_reload_32", [](Bench& b) { reload_edge(b, 32); }, "");
  add("edge_reload_64", [](Bench& b) { reload_edge(b, 64); }, "");
  add("edge_reload_128", [](Bench& b) { reload_edge(b, 128); }, "");
  add("edge_noise_extremes", noise_extremes, "row 19");
  add("edge_noise_written_open", noise_written_open, "");
  add("edge_reset_window_sum", reset_window_sum, "");
  add("edge_stop_window_sum", stop_window_sum, "");
  add("edge_first_path_27", first_path_27, "");
  add("edge_fp_full", fp_full, "row 19");
  add("edge_stop_at_sfd", stop_at_sfd, "");
  add("edge_estimate_extremes", estimate_extremes, "");
  add("edge_acquisition_one", acquisition_one, "");
  add("edge_half_sample_1024_plus", [](Bench& b) { half_sample_1024(b, 40.0, 40.0); }, "row 18");
  add("edge_half_sample_1024_inverse", [](Bench& b) { half_sample_1024(b, -40.0, 40.0); }, "row 18");
  add("edge_lost_before_reload", [](Bench& b) { lost_after_cut(b, 256, 19, 0, 20.0); }, "");
  add("edge_lost_after_reloads", [](Bench& b) { lost_after_cut(b, kPreambleMax, 195, 4, 20.0); }, "");
  add("edge_lost_before_reload_12db", [](Bench& b) { lost_after_cut(b, 256, 19, 0, 12.0); }, "");
  add("edge_lost_after_reloads_12db", [](Bench& b) { lost_after_cut(b, kPreambleMax, 195, 4, 12.0); }, "");
  add_lock_cases(list);
}

}  // namespace rxtb
