// Receiver top-level cases of the synchronisation path

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>

#include "rx_cases.h"

namespace rxtb {

namespace {

using al_channel::Complex;

// First-path and noise settings after reset
constexpr int kFpReset = static_cast<int>((AL_RX_W_CIR_RESET & AL_RX_W_CIR_FP_MASK) >> AL_RX_W_CIR_FP_SHIFT);
constexpr double kNoiseMultiple =
    static_cast<double>((AL_RX_W_CIR_RESET & AL_RX_W_CIR_NOISE_MASK) >> AL_RX_W_CIR_NOISE_SHIFT) / 16.0;

// Draw an arrival, a carrier offset shared with the clock and a carrier phase, in that order
void random_one_crystal(Bench& b, Air& air) {
  air.tau = 64.0 * fraction(b);
  air.carrier_ppm = 40.0 * (2.0 * fraction(b) - 1.0);
  air.clock_ppm = air.carrier_ppm;
  air.carrier_phase = kTwoPi * fraction(b);
}

// Counts of the running sum at which the weights are reloaded, up to a bound
std::vector<int64_t> reload_counts(int64_t most) {
  std::vector<int64_t> counts = {32};
  for (int64_t count = 64; count <= most; count += 64) counts.push_back(count);
  return counts;
}

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

// Window sample 0: the first ADC sample at or after T_open
int64_t sample_zero(const Bench& b, int64_t t_open) {
  return b.adc_phase() + kSampleUnits * (floor_div(t_open - b.adc_phase() - 1, kSampleUnits) + 1);
}

// Window symbols from sample 0 to a bench time
double window_position(int64_t sample0, double time) {
  return (time - static_cast<double>(sample0)) / (kSampleUnits * kSymbolSamples);
}

// Bench time of tap 0 of the frame's first chip on the earliest path
double first_chip_time(const ChannelSource& s) {
  const al_channel::Config& c = s.config();
  double earliest = c.paths[0].delay;
  for (const auto& p : c.paths) earliest = std::min(earliest, p.delay);
  return s.to_bench(static_cast<double>(s.truth().t_first) + c.tau + earliest);
}

// W_CIR with another first-path fraction, every other field at its reset value
uint32_t cir_with_fraction(int fp) {
  return (AL_RX_W_CIR_RESET & ~AL_RX_W_CIR_FP_MASK) | (static_cast<uint32_t>(fp) << AL_RX_W_CIR_FP_SHIFT);
}

// One beacon as a case sends it
struct Shot {
  al::Desc desc;
  Air air;
  int64_t open_to_first = 2 * kSym;
  uint32_t cir = AL_RX_W_CIR_RESET;
  double tolerance = 32.0;
  int status = AL_RX_OK;
  uint64_t payload_seed = 1;
  bool no_sfd = false;          // the preamble runs on for preamble_symbols and stops
  int preamble_symbols = 0;
};

// What the window did, on the window's symbol grid
struct Seen {
  Window w;
  Record r;
  std::shared_ptr<ChannelSource> source;
  int64_t sample0 = 0;
  double first = 0.0;  // window position of the first preamble chip
  int64_t lock = -1;   // window symbol in which lock was seen
  double lock_at = -1.0;
  bool received = false;
};

Seen shoot(Host& h, const Shot& x, const char* what) {
  Bench& b = h.bench();
  Placement p = place(b, x.open_to_first);
  Seen seen;
  seen.source = source_at(b, x.desc, x.payload_seed, p, x.air);
  if (x.no_sfd) {
    Composed c;
    c.desc = x.desc;
    c.preamble_symbols = x.preamble_symbols;
    c.sfd = false;
    seen.source->replace_chips(compose_chips(c), seen.source->truth().t_first);
  }
  b.set_source(seen.source);
  seen.sample0 = sample_zero(b, p.t_open);
  seen.first = window_position(seen.sample0, first_chip_time(*seen.source));
  b.note("%s: %s, first preamble chip at window symbol %.3f, tau %.2f, carrier %.1f ppm, clock %.1f ppm%s", what,
         mode_name(x.desc), seen.first, x.air.tau, x.air.carrier_ppm, x.air.clock_ppm,
         x.air.noise ? ", AWGN" : ", clean");
  if (x.air.noise) b.note("%s: Eb/N0 %.1f dB, noise seed %" PRIu64, what, x.air.ebn0_db, x.air.seed);

  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.cir = x.cir;
  Window w = h.start(c);
  if (!w.taken) return seen;
  uint64_t limit = end_limit(b, *seen.source);
  if (x.no_sfd) limit = w.c_search + (x.preamble_symbols + 200) * kSym / kUnitsPerCycle;
  h.watch(w, limit);
  Expect e;
  e.status = x.status;
  e.beacon = seen.source;
  e.timestamp_tolerance = x.tolerance;
  h.finish(w, e, &seen.r);
  seen.w = w;
  if (w.saw(kPhaseSfd)) {
    seen.lock_at = window_position(seen.sample0, static_cast<double>(b.time_of(w.first(kPhaseSfd) - 1)));
    seen.lock = static_cast<int64_t>(std::floor(seen.lock_at));
  }
  seen.received = seen.r.valid && seen.r.status == AL_RX_OK;
  return seen;
}

// Lock comes after the verify integration that follows the detecting one
int64_t detect_symbol(const Seen& s) {
  return std::llround(s.lock_at - kLockDelaySymbols) - kAcqSymbols - kVerifySymbols;
}

// Open the window so that the first preamble chip falls at a window position
int64_t open_at(double position) { return static_cast<int64_t>(std::llround(position * kSym)); }

// Open the window inside the preamble so that the SFD's first symbol falls at a window position
int64_t open_for_sfd(int preamble, double sfd_position) { return open_at(sfd_position - preamble); }

// Ideal coherent sum of preamble symbols [first, end), each chip's sample derotated by the channel's
// own carrier, taken delta samples from the peak of the path with the given delay. The design's
// estimate differs by its carrier error and grid, so the sums only show what a case sets up.
Complex ideal_tap(ChannelSource& s, int first, int end, double delay, int delta, bool noise_only) {
  al_channel::Channel& ch = s.channel();
  const al_channel::Truth& t = ch.truth();
  const al_channel::Config& c = ch.config();
  double rate = c.carrier_ppm * 1e-6 * al_channel::kCarrierCyclesPerUnit;
  Complex sum{0.0, 0.0};
  for (int symbol = std::max(first, 0); symbol < end; symbol++) {
    size_t base = static_cast<size_t>(kChipsPerSymbol) * static_cast<size_t>(symbol);
    if (base + kChipsPerSymbol > t.rmarker_chip) break;
    double peak = static_cast<double>(t.t_first) + al_channel::kChipUnits * static_cast<double>(base) + c.tau + delay +
                  al_channel::kPulsePeakUnits;
    int64_t k0 = std::llround((ch.to_rx(peak) - static_cast<double>(c.adc_start)) / kSampleUnits) + delta;
    for (int j = 0; j < kChipsPerSymbol; j++) {
      int8_t chip = t.chips[base + static_cast<size_t>(j)];
      if (chip == 0) continue;
      int64_t k = k0 + 2 * j;
      Complex x = noise_only ? ch.noise(k) : ch.sample(k);
      double turns = rate * (ch.true_time(k) - static_cast<double>(t.t_first));
      double angle = kTwoPi * (turns - std::floor(turns)) + c.carrier_phase;
      sum += static_cast<double>(chip) * x * std::polar(1.0, -angle);
    }
  }
  return sum;
}

// Preamble symbol mostly inside a window symbol
int preamble_symbol_at(const Seen& s, int64_t window_symbol) {
  return static_cast<int>(std::lround(static_cast<double>(window_symbol) - s.first));
}

// Watchdog of a case from its beacons' preamble symbols
void watchdog_for(Bench& b, int64_t symbols) {
  b.set_watchdog(static_cast<uint64_t>((symbols * kSym) / kUnitsPerCycle) * 2 + 400000);
}

al::Desc pick(Bench& b, int chips, int burst, int preamble, int psdu, uint8_t sfd, int shape) {
  return beacon(chips, burst, preamble, psdu, static_cast<int>(b.random() % 18), sfd, seed_of(b), shape);
}

// Cases: limits of the detecting integration

// The detecting integration ends with the first preamble symbol (d = F - N + 1) or starts with it
// (d = F). A 1,024-symbol preamble must be received in both, so the SFD limit must leave room for
// the SFD's end at F + 1,032 whatever d is.
void limit_first_symbol(Bench& b, bool last) {
  Host h(b);
  h.init();
  watchdog_for(b, 1200);
  Shot x;
  x.desc = pick(b, 128, 1, 1024, 16, 0x96, 1);
  x.air.tau = 8.0 * fraction(b);
  x.air.carrier_ppm = last ? 30.0 : -30.0;
  x.air.clock_ppm = x.air.carrier_ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();

  // The first chip 40 samples into symbol N - 1, or on the first sample of symbol N; a pulse starts
  // 1.5 samples after its chip's tap 0, so symbol N - 1 then holds no preamble energy
  int64_t f = last ? kAcqSymbols - 1 : kAcqSymbols;
  x.open_to_first = f * kSym + (last ? 40 * kSampleUnits : 0);
  int64_t d = last ? 0 : kAcqSymbols;
  int64_t sfd_end = f + x.desc.preamble_len + kSfdSymbols;
  b.note("first preamble symbol in window symbol %" PRId64 ", the %s of the detecting integration: expect d = %" PRId64
         ", lock in symbol %" PRId64 ", SFD end near symbol %" PRId64 ", limit d + N + %d = %" PRId64,
         f, last ? "last" : "first", d, d + kAcqSymbols + kVerifySymbols, sfd_end, kSfdLimitSymbols,
         d + kAcqSymbols + kSfdLimitSymbols);
  Seen s = shoot(h, x, last ? "first symbol last" : "first symbol first");
  b.note("lock seen at window symbol %.2f, so d = %" PRId64, s.lock_at, detect_symbol(s));
  if (s.lock >= 0 && detect_symbol(s) != d)
    b.fail("lock at window symbol %.2f gives d = %" PRId64 ", not the %" PRId64 " the case is built on", s.lock_at,
           detect_symbol(s), d);
  if (!s.received) b.fail("1,024-symbol preamble not received");
}

// A preamble that stops without an SFD, its first symbol the last of the detecting integration:
// SFD_TIMEOUT when window sample 1016 (d + N + 1,040) is taken
void limit_no_sfd(Bench& b) {
  Host h(b);
  h.init();
  watchdog_for(b, 1300);
  Shot x;
  x.desc = pick(b, 512, 0, 1024, 20, 0x3C, 0);
  x.no_sfd = true;
  x.preamble_symbols = 1150;
  x.air.tau = 8.0 * fraction(b);
  x.status = AL_RX_SFD_TIMEOUT;
  x.open_to_first = (kAcqSymbols - 1) * kSym + 100 * kSampleUnits;
  int64_t d = 0;
  int64_t limit_symbol = d + kAcqSymbols + kSfdLimitSymbols;
  b.note("preamble of %d symbols without an SFD from window symbol %" PRId64 ", expect d = 0 and SFD_TIMEOUT at window "
         "sample %" PRId64,
         x.preamble_symbols, kAcqSymbols - 1, kSymbolSamples * limit_symbol);
  Seen s = shoot(h, x, "no SFD");
  if (s.lock < 0) {
    b.fail("the preamble was never locked");
    return;
  }
  if (detect_symbol(s) != d)
    b.fail("lock at window symbol %.2f gives d = %" PRId64 ", not the %" PRId64 " the case is built on", s.lock_at,
           detect_symbol(s), d);

  // The word that holds the limit sample, and the front's latency after it
  int64_t sample = s.sample0 + kSampleUnits * kSymbolSamples * limit_symbol;
  uint64_t earliest = b.cycle_at(static_cast<double>(b.word_grid(sample)));
  uint64_t latest = earliest + 64;
  b.note("window ended in cycle %" PRIu64 ", limit word in cycle %" PRIu64 " (the old limit d + %d would be %" PRIu64
         ")",
         s.w.c_e, earliest, kSfdLimitSymbols,
         b.cycle_at(static_cast<double>(
             b.word_grid(s.sample0 + kSampleUnits * kSymbolSamples * (d + kSfdLimitSymbols)))));
  if (s.w.c_e < earliest || s.w.c_e > latest)
    b.fail("SFD_TIMEOUT in cycle %" PRIu64 ", expected %" PRIu64 " to %" PRIu64, s.w.c_e, earliest, latest);
}

// Cases: long preambles at the offset limits

// 1,024 symbols at 40 ppm move the path by about 40 samples, so the grid steps about 38 times while
// the window sum runs
void long_preamble_offset(Bench& b, double ppm, int chips, int burst) {
  Host h(b);
  h.init();
  watchdog_for(b, 1200);
  Shot x;
  x.desc = pick(b, chips, burst, 1024, 20, sfd_of(b), burst);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.payload_seed = b.random();
  x.open_to_first = open_at(2.0 + 3.0 * fraction(b));
  double drift = ppm * 1e-6 * kSymbolSamples * x.desc.preamble_len;
  b.note("the path moves %.1f samples over the preamble, %.0f grid steps", drift, std::fabs(std::trunc(drift)));
  Seen s = shoot(h, x, ppm > 0 ? "+40 ppm" : "-40 ppm");
  int64_t rake = s.lock + kLockToRake;
  b.note("lock in window symbol %" PRId64 ", about %" PRId64 " symbols in the window sum at the SFD", s.lock,
         static_cast<int64_t>(s.first) + x.desc.preamble_len + kSfdSymbols - rake);
  if (!s.received) b.fail("beacon at %.0f ppm not received", ppm);
}

// Cases: first-path rules

// Single path, shape 1 (no sidelobes), a first-path fraction of 1/16 and the noise multiple at its
// reset value: noise taps before the path stand above the fraction in the window sum but below the
// multiple of the noise floor. A noise tap taken for the first path moves the timestamp by several
// samples.
void noise_tap(Bench& b) {
  Host h(b);
  h.init();
  const int fp = 0x10;
  const int beacons = 4;
  watchdog_for(b, beacons * 160);
  int premises = 0;
  for (int k = 0; k < beacons; k++) {
    Shot x;
    x.desc = pick(b, 512, k % 2, 128, 20, sfd_of(b), 1);
    random_one_crystal(b, x.air);
    x.air.noise = true;
    x.air.ebn0_db = 10.0;
    x.air.seed = b.random();
    x.payload_seed = b.random();
    x.open_to_first = open_at(2.0 + 4.0 * fraction(b));
    x.cir = cir_with_fraction(fp);
    x.tolerance = 64.0;
    b.note("beacon %d: first-path fraction %d/256, noise multiple %.2f", k, fp, kNoiseMultiple);
    Seen s = shoot(h, x, "noise tap");
    if (s.lock < 0) continue;

    // The window sum from the first raked symbol to the SFD, in the ideal model
    int first = preamble_symbol_at(s, s.lock + kLockToRake);
    int end = x.desc.preamble_len;
    double path = std::abs(ideal_tap(*s.source, first, end, 0.0, 0, false));
    double largest = 0.0;
    double mean = 0.0;
    int above = 0;
    for (int delta = -27; delta <= -3; delta++) {
      double m = std::abs(ideal_tap(*s.source, first, end, 0.0, delta, true));
      largest = std::max(largest, m);
      mean += m / 25.0;
      if (m > path * fp / 256.0) above++;
    }
    b.note("beacon %d: %d symbols summed, %d of 25 noise taps before the path above %d/256 of it, largest %.3f of the "
           "path and %.2f times the mean noise tap",
           k, end - first, above, fp, largest / path, largest / mean);
    if (above > 0 && largest < kNoiseMultiple * mean) premises++;
  }
  b.note("%d of %d beacons had a noise tap above the fraction and every noise tap below the noise multiple", premises,
         beacons);
  if (premises == 0) b.fail("no beacon had a noise tap between the two rules, so the case tested nothing");
  if (h.figures().received != beacons) b.fail("%d of %d beacons received", h.figures().received, beacons);
}

// Two paths, the first 10 samples before the later one. The first path stands at 0.375 of the
// later one until two symbols into the window sum and at 0.6 from then on, as when an obstruction
// clears: below the reset fraction of one half in the first estimate, above it in the full sum,
// and above the placement fraction throughout. Two beacons are clean and two at 10 dB.
void first_path_full_sum(Bench& b) {
  Host h(b);
  h.init();
  const int beacons = 4;
  const double early = 0.375;
  const double late = 0.6;
  const double separation = 320.0;
  const double fp = kFpReset / 256.0;
  watchdog_for(b, beacons * 560);
  int premises = 0;
  for (int k = 0; k < beacons; k++) {
    bool noise = k >= 2;
    Shot x;
    x.desc = pick(b, 512, k % 2, 512, 20, sfd_of(b), 1);
    random_one_crystal(b, x.air);
    x.open_to_first = open_at(1.0 + 5.0 * fraction(b));
    double first_at = static_cast<double>(x.open_to_first) / kSym;
    int64_t clears = kAcqSymbols + kVerifySymbols + kLockToRake + 2;
    double angle = kTwoPi * fraction(b);
    al_channel::Path first{0.0, {late * std::cos(angle), late * std::sin(angle)}};
    first.early_chips = static_cast<size_t>(kChipsPerSymbol) * static_cast<size_t>(std::ceil(clears - first_at));
    first.early_scale = early / late;
    x.air.paths = {first, al_channel::Path{separation, {1.0, 0.0}}};
    x.air.noise = noise;
    x.air.ebn0_db = 10.0;
    x.air.seed = b.random();
    x.payload_seed = b.random();
    x.tolerance = noise ? 64.0 : 32.0;
    b.note("beacon %d: first path %.3f of the later one until window symbol %" PRId64 ", then %.3f, %.0f units "
           "earlier, fraction %.3f",
           k, early, clears, late, separation, fp);
    Seen s = shoot(h, x, "first path");
    if (s.lock < 0) continue;

    // The first estimate's E symbols and the full sum to the SFD, in the ideal model, each path at
    // its largest tap of three
    int estimate = preamble_symbol_at(s, s.lock + 1 + 9);
    int rake = preamble_symbol_at(s, s.lock + kLockToRake);
    int end = x.desc.preamble_len;
    auto peak = [&](double delay, int from, int to) {
      double m = 0.0;
      for (int delta = -1; delta <= 1; delta++)
        m = std::max(m, std::abs(ideal_tap(*s.source, from, to, delay, delta, false)));
      return m;
    };
    double at_e = peak(0.0, estimate, estimate + static_cast<int>(kCirSymbols)) /
                  peak(separation, estimate, estimate + static_cast<int>(kCirSymbols));
    double full = peak(0.0, rake, end) / peak(separation, rake, end);
    b.note("beacon %d: first path %.3f of the later one over the %" PRId64 " estimate symbols, %.3f over the %d "
           "symbols of the window sum, fraction %.3f",
           k, at_e, kCirSymbols, full, end - rake, fp);
    if (!noise && at_e < fp && full > fp) premises++;
  }

  // Noise moves the first estimate of the beacons at 10 dB, so only the clean ones must meet it
  b.note("%d of 2 clean beacons had the first path below the fraction in the first estimate only", premises);
  if (premises < 2) b.fail("%d of 2 clean beacons met the case's premise", premises);
  if (h.figures().received != beacons) b.fail("%d of %d beacons received", h.figures().received, beacons);
}

// Cases: the window sum and the SFD

// The SFD's first symbol placed three symbols before a reload of the weights, which comes after
// the add that brings the window sum's count (raked symbols) to 32, 64, then every 64
void reload_in_sfd(Bench& b, bool noise) {
  Host h(b);
  h.init();
  struct Target {
    int64_t count;
    int preamble;
  };
  const Target targets[] = {{32, 128}, {64, 128}, {128, 256}, {192, 256}};
  watchdog_for(b, 4 * 300);
  int inside = 0;
  for (const Target& t : targets) {
    Shot x;
    x.desc = pick(b, t.preamble == 128 ? 128 : 512, t.preamble == 128 ? 1 : 0, t.preamble, 24, 0x5A, 1);
    random_one_crystal(b, x.air);
    x.air.noise = noise;
    x.air.ebn0_db = 10.0;
    x.air.seed = b.random();
    x.payload_seed = b.random();
    if (noise) x.tolerance = 64.0;
    int64_t lock = kAcqSymbols + kVerifySymbols;
    double sfd_at = static_cast<double>(lock + kLockToRake + t.count - 3) - 0.4;
    x.open_to_first = open_for_sfd(t.preamble, sfd_at);
    b.note("reload at count %" PRId64 ": window opened %.1f symbols into the preamble, SFD from window symbol %.1f "
           "against a nominal reload at symbol %" PRId64,
           t.count, t.preamble - sfd_at, sfd_at, lock + kLockToRake + t.count);
    Seen s = shoot(h, x, "reload");
    if (s.lock < 0) continue;

    // Where the reloads fell against the SFD
    int64_t rake = s.lock + kLockToRake;
    double sfd_first = s.first + t.preamble;
    for (int64_t count : reload_counts(256)) {
      int64_t symbol = rake + count;
      if (static_cast<double>(symbol) > sfd_first && static_cast<double>(symbol) < sfd_first + kSfdSymbols - 0.5) {
        b.note("the reload at count %" PRId64 " takes effect at window symbol %" PRId64 ", inside the SFD (%.1f to %.1f)",
               count, symbol, sfd_first, sfd_first + kSfdSymbols);
        inside++;
      }
    }
  }
  b.note("%d reloads fell inside an SFD", inside);
  if (inside == 0) b.fail("no reload fell inside an SFD, so the case tested nothing");
  if (h.figures().received != 4) b.fail("%d of 4 beacons received", h.figures().received);
}

// SFD bytes with many inverted symbols at the operating point, in the weakest mode. Each symbol
// enters the window sum with the sign of its own rake output, so the SFD must add to the sum.
void sfd_inverted_low_snr(Bench& b) {
  Host h(b);
  h.init();
  const uint8_t patterns[] = {0xFF, 0x7E, 0xDB, 0xA5};
  watchdog_for(b, 4 * 160);
  for (uint8_t sfd : patterns) {
    Shot x;
    x.desc = pick(b, 512, 1, 128, 20, sfd, sfd & 1);
    random_one_crystal(b, x.air);
    x.air.noise = true;
    x.air.ebn0_db = 8.0;
    x.air.seed = b.random();
    x.payload_seed = b.random();
    x.open_to_first = open_at(1.0 + 4.0 * fraction(b));
    x.tolerance = 64.0;
    int inverted = __builtin_popcount(sfd);
    b.note("SFD 0x%02x, %d of 8 symbols inverted", sfd, inverted);
    shoot(h, x, "inverted SFD");
  }
  h.figures().print("inverted SFD symbols at 8 dB");
  if (h.figures().received != 4) b.fail("%d of 4 beacons received", h.figures().received);
}

// A window opened late in a 128-symbol preamble, so that the SFD comes a few symbols after the
// first raked symbol and the window sum holds few symbols
void mid_preamble_few(Bench& b) {
  Host h(b);
  h.init();
  struct Late {
    int64_t raked;  // preamble symbols raked before the SFD
    bool noise;
  };
  const Late lates[] = {{4, false}, {8, false}, {6, true}};
  watchdog_for(b, 3 * 160);
  for (const Late& late : lates) {
    Shot x;
    x.desc = pick(b, 128, late.noise ? 1 : 0, 128, 12, sfd_of(b), 0);
    random_one_crystal(b, x.air);
    x.air.noise = late.noise;
    x.air.ebn0_db = 10.0;
    x.air.seed = b.random();
    x.payload_seed = b.random();
    if (late.noise) x.tolerance = 64.0;
    int64_t rake = kAcqSymbols + kVerifySymbols + kLockToRake;
    double sfd_at = static_cast<double>(rake + late.raked) - 0.3;
    x.open_to_first = open_for_sfd(x.desc.preamble_len, sfd_at);
    b.note("window opened %.1f symbols into the preamble, SFD from window symbol %.1f, nominally %" PRId64
           " raked symbols before it",
           x.desc.preamble_len - sfd_at, sfd_at, late.raked);
    Seen s = shoot(h, x, "late window");
    if (s.lock >= 0)
      b.note("lock in window symbol %" PRId64 ", so about %.1f raked symbols before the SFD", s.lock,
             s.first + x.desc.preamble_len - static_cast<double>(s.lock + kLockToRake));
  }
  h.figures().print("late windows");
  if (h.figures().received != 3) b.fail("%d of 3 beacons received", h.figures().received);
}

}  // namespace

void add_sync_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers) {
    list.push_back({name, std::move(run), covers, 0});
  };
  add("sync_noise_tap", noise_tap, "");
  add("sync_first_path_full_sum", first_path_full_sum, "row 19");
  add("sync_1024_plus_40", [](Bench& b) { long_preamble_offset(b, 40.0, 512, 1); }, "row 18");
  add("sync_1024_minus_40", [](Bench& b) { long_preamble_offset(b, -40.0, 128, 0); }, "row 18");
  add("sync_limit_first_last", [](Bench& b) { limit_first_symbol(b, true); }, "row 20");
  add("sync_limit_first_first", [](Bench& b) { limit_first_symbol(b, false); }, "row 20");
  add("sync_limit_no_sfd", limit_no_sfd, "row 20");
  add("sync_reload_in_sfd", [](Bench& b) { reload_in_sfd(b, false); }, "");
  add("sync_reload_in_sfd_noise", [](Bench& b) { reload_in_sfd(b, true); }, "");
  add("sync_sfd_inverted_low_snr", sfd_inverted_low_snr, "");
  add("sync_mid_preamble_few", mid_preamble_few, "");
}

}  // namespace rxtb
