// Receiver top-level cases of the late lock, the lost preamble and the phase loop

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>

#include "rx_cases.h"

namespace rxtb {

namespace {

// The 512-chip, 124.8 MHz mode
constexpr int kHardChips = 512;
constexpr int kHardBurst = 1;

// Symbols from lock to the first rake symbol, and from lock to the end of the first carrier
// estimate's symbols (its first symbol starts at least 20 samples after lock, and 24 pairs take 25)
constexpr double kLockToFirstRake = kLockToRake;
constexpr double kLockToEstimateEnd = 26.0 + 20.0 / kSymbolSamples;

// Latest lock measured in the hardest mode at -40 ppm, in preamble symbols after the first
constexpr double kLatestLock = 86.9;

// Lock follows the end of the verify integration by this much in a window that opens inside the
// preamble, so a window opened kAcqSymbols + kVerifySymbols + this before the target locks there
constexpr double kLockAfterVerify = kLockDelaySymbols;

// Weight reloads by count of summed symbols
constexpr int64_t kFirstReload = 32;
constexpr int64_t kSecondReload = 64;

// A cut preamble must end SFD_TIMEOUT within this many symbols of the cut
constexpr double kLostWithin = 40.0;

// Phase turn per preamble symbol for one ppm of carrier offset
constexpr double kTurnsPerPpm = 1e-6 * al_channel::kCarrierCyclesPerUnit * kSymbolUnits;

// A first path 27 ADC samples before the strongest, the farthest that the placement searches
constexpr double kEdgeSpacing = 27.0 * kSampleUnits;

// Clean-channel timestamp limit of the interface specification, half an ADC sample
constexpr double kCleanLimit = 16.0;

// Position of a bench time in preamble symbols after the first chip on a path
double preamble_position(ChannelSource& s, double bench_time, double delay) {
  const al_channel::Config& c = s.config();
  double t = s.channel().to_true(bench_time - static_cast<double>(s.offset()));
  return (t - static_cast<double>(s.t_first()) - c.tau - delay) / kSymbolUnits;
}

// True time at which a path carries a preamble position
double path_true_time(const ChannelSource& s, double position, double delay) {
  return static_cast<double>(s.t_first()) + s.config().tau + delay + position * kSymbolUnits;
}

// Arrival of the RMARKER on a path, on the bench clock
double path_arrival(const ChannelSource& s, double delay) {
  return s.to_bench(static_cast<double>(s.truth().t_r) + s.config().tau + delay);
}

uint8_t sfd_at_least(Bench& b, int distance) {
  uint8_t sfd = sfd_of(b);
  while (sfd_distance(sfd) < distance) sfd = sfd_of(b);
  return sfd;
}

// One beacon as a case sends it, with work to do once STATUS shows the lock
struct Shot {
  al::Desc desc;
  Air air;
  int64_t open_to_first = 2 * kSym;
  uint64_t payload_seed = 1;
  int status = AL_RX_OK;
  bool check_timestamp = true;
  double tolerance = 32.0;
  uint64_t watch_extra = 0;
  std::function<void(ChannelSource&, double)> at_lock;  // source and the lock's bench time
};

struct Seen {
  Window w;
  Record r;
  std::shared_ptr<ChannelSource> source;
  double lock_time = -1.0;      // bench time of the cycle before STATUS reads SFD
  double lock_position = -1.0;  // in preamble symbols on the first path
};

Seen shoot(Host& h, const Shot& x, const char* what) {
  Bench& b = h.bench();
  Seen seen;
  Placement p = place(b, x.open_to_first);
  seen.source = source_at(b, x.desc, x.payload_seed, p, x.air);
  b.set_source(seen.source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  b.note("%s: %s, window opens %.2f symbols %s the first chip, tau %.2f, carrier %.2f ppm, clock %.2f ppm, %s", what,
         mode_name(x.desc), std::fabs(static_cast<double>(x.open_to_first)) / kSym,
         x.open_to_first >= 0 ? "before" : "after", x.air.tau, x.air.carrier_ppm, x.air.clock_ppm,
         x.air.noise ? "AWGN" : "clean");
  if (x.air.noise) b.note("%s: Eb/N0 %.1f dB, noise seed %" PRIu64, what, x.air.ebn0_db, x.air.seed);

  // Act on the lock as soon as STATUS shows it
  ChannelSource& source = *seen.source;
  double earliest = x.air.paths[0].delay;
  for (const auto& path : x.air.paths) earliest = std::min(earliest, path.delay);
  h.set_hook([&](Window& w) {
    if (seen.lock_time >= 0.0 || !w.saw(kPhaseSfd)) return;
    seen.lock_time = static_cast<double>(b.time_of(w.first(kPhaseSfd) - 1));
    seen.lock_position = preamble_position(source, seen.lock_time, earliest);
    if (x.at_lock) x.at_lock(source, seen.lock_time);
  });
  Window w = h.start(c);
  if (!w.taken) {
    h.set_hook({});
    return seen;
  }
  h.watch(w, end_limit(b, source) + x.watch_extra);
  h.set_hook({});

  Expect e;
  e.status = x.status;
  e.beacon = seen.source;
  e.check_timestamp = x.check_timestamp;
  e.timestamp_tolerance = x.tolerance;
  h.finish(w, e, &seen.r);
  seen.w = w;
  if (seen.lock_time >= 0.0)
    b.note("%s: lock at preamble symbol %.2f (cycle %" PRIu64 "), record %s", what, seen.lock_position,
           w.first(kPhaseSfd) - 1, seen.r.valid ? status_name(seen.r.status) : "missing");
  else
    b.fail("%s: STATUS never read SFD", what);
  return seen;
}

// Cases: lock at the latest measured symbol

// A 128-symbol beacon in the hardest mode at -40 ppm whose window opens inside the preamble, so
// that lock comes no earlier than the latest lock measured in the link run. The rest of the
// preamble must hold the estimate, the first rake symbols and the SFD.
void late_lock(Bench& b, bool noisy) {
  Host h(b);
  h.init();
  Shot x;
  x.desc = beacon(kHardChips, kHardBurst, 128, 20, static_cast<int>(b.random() % 18), sfd_at_least(b, 3),
                  seed_of(b), static_cast<int>(b.random() % 2));
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = -40.0;
  x.air.clock_ppm = -40.0;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.air.noise = noisy;
  x.air.ebn0_db = 8.0;
  x.air.seed = b.random();
  x.payload_seed = b.random();
  x.tolerance = noisy ? 64.0 : 32.0;

  // Open the window so that the verify integration ends just before the latest lock
  double open_at = kLatestLock + 0.3 - static_cast<double>(kAcqSymbols + kVerifySymbols) - kLockAfterVerify;
  x.open_to_first = -static_cast<int64_t>(std::llround(open_at * kSym));
  Seen s = shoot(h, x, "late lock");
  if (s.lock_time < 0.0) return;

  // Premise: lock no earlier than the latest measured one, and within a symbol of it
  b.note("lock at preamble symbol %.2f, %.2f after the first preamble symbol in the window; the first rake symbol "
         "follows by the budget of %.0f, near preamble symbol %.1f, with the SFD from symbol %d",
         s.lock_position, s.lock_position - std::ceil(open_at), kLockToFirstRake,
         s.lock_position + kLockToFirstRake, x.desc.preamble_len);
  if (s.lock_position < kLatestLock || s.lock_position > kLatestLock + 1.0)
    b.fail("premise: lock at preamble symbol %.2f, expected %.1f to %.1f", s.lock_position, kLatestLock,
           kLatestLock + 1.0);
  if (!s.r.valid || s.r.status != AL_RX_OK) b.fail("beacon locked at preamble symbol %.2f not received", s.lock_position);
  h.figures().print("late lock");
}

// Cases: the air cut against a weight reload

// A beacon at 8 dB whose air stops at a preamble symbol placed from the lock that STATUS shows:
// offset raked symbols from the reload at a count of 64, counted from the first rake symbol of the
// budget. The window must end SFD_TIMEOUT within 40 symbols of the cut, find no SFD and leave no
// other record.
void cut_at_reload(Bench& b, int64_t offset) {
  Host h(b);
  h.init();
  Shot x;
  int preamble = 256;
  x.desc = beacon(kHardChips, kHardBurst, preamble, 20, static_cast<int>(b.random() % 18), sfd_at_least(b, 3),
                  seed_of(b), static_cast<int>(b.random() % 2));
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = 40.0 * (2.0 * fraction(b) - 1.0);
  x.air.clock_ppm = x.air.carrier_ppm;
  x.air.carrier_phase = kTwoPi * fraction(b);
  x.air.noise = true;
  x.air.ebn0_db = 8.0;
  x.air.seed = b.random();
  x.payload_seed = b.random();
  x.open_to_first = static_cast<int64_t>((1.2 + 0.6 * fraction(b)) * kSym);
  x.status = AL_RX_SFD_TIMEOUT;
  x.check_timestamp = false;
  x.watch_extra = static_cast<uint64_t>((kAcqSymbols + kSfdLimitSymbols + 40) * kSym / kUnitsPerCycle);
  b.set_watchdog(static_cast<uint64_t>((preamble + kAcqSymbols + kSfdLimitSymbols + 200) * kSym / kUnitsPerCycle));

  // Cut at the first preamble symbol that starts at or after the planned raked symbol
  int cut_symbol = -1;
  double planned = 0.0;
  x.at_lock = [&](ChannelSource& source, double lock_time) {
    double lock = preamble_position(source, lock_time, 0.0);
    planned = lock + kLockToFirstRake + static_cast<double>(kSecondReload + offset);
    cut_symbol = static_cast<int>(std::ceil(planned));
    source.cut_at_chip(static_cast<size_t>(kChipsPerSymbol) * static_cast<size_t>(cut_symbol));
    b.note("lock at preamble symbol %.2f: air cut at preamble symbol %d, raked symbol %.2f of the budget, %+" PRId64
           " from the reload at %" PRId64,
           lock, cut_symbol, static_cast<double>(cut_symbol) - lock - kLockToFirstRake, offset, kSecondReload);
  };
  Seen s = shoot(h, x, "cut");
  if (cut_symbol < 0) return;
  if (cut_symbol >= preamble) b.fail("premise: the cut at preamble symbol %d lies past the preamble", cut_symbol);

  // The record and when the window ended, against the cut
  if (!s.w.ended) return;
  double end_at = preamble_position(*s.source, static_cast<double>(b.time_of(s.w.c_e)), 0.0);
  b.note("window ended %s in cycle %" PRIu64 ", at preamble symbol %.2f, %.2f symbols after the cut (bound %.0f)",
         s.r.valid ? status_name(s.r.status) : "without a record", s.w.c_e, end_at, end_at - cut_symbol, kLostWithin);
  if (s.w.saw(kPhaseData)) b.fail("an SFD was found in cycle %" PRIu64 " of a cut preamble", s.w.first(kPhaseData) - 1);
  if (end_at < cut_symbol) b.fail("the window ended %.2f symbols before the cut", cut_symbol - end_at);
  if (end_at - cut_symbol > kLostWithin)
    b.fail("the window ended %.2f symbols after the cut, expected SFD_TIMEOUT within %.0f", end_at - cut_symbol,
           kLostWithin);

  // No record after the window's own
  b.idle(static_cast<uint64_t>(64 * kSym / kUnitsPerCycle));
  uint32_t count = b.expect_read(AL_RX_REC_COUNT_OFFSET, false, "REC_COUNT") & AL_RX_REC_COUNT_MASK;
  uint32_t phase = b.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS") & AL_RX_STATUS_PHASE_MASK;
  if (count != 0 || phase != kPhaseIdle)
    b.fail("64 symbols after the record: REC_COUNT %u, PHASE %s", count, phase_name(static_cast<int>(phase)));
}

// Cases: first paths on the rake window's end taps

// Delay that puts a path's pulse peak phase units after an ADC sample of the bench's grid
double tau_for_peak(Bench& b, const al::Desc& d, int64_t open_to_first, double phase) {
  Placement p = place(b, open_to_first);
  double peak = static_cast<double>(p.t_first + static_cast<int64_t>(al::frame_span_units(d))) +
                al_channel::kPulsePeakUnits;
  double shift = phase - sample_phase(b, peak);
  return shift - kSampleUnits * std::floor(shift / kSampleUnits);
}

// Pulse peaks of the edge cases against the nearest ADC sample, toward the tap outside the window
// (units), then two drawn arrivals, the second at the offset limit
constexpr double kEdgeLean[] = {15.0, 8.0};
constexpr int kEdgeShots = 4;

// Two clean paths, the first at 0.6 of the later one and 27 samples before it, so that the window
// starts on the first path (rake tap 0). The first peaks lean toward the tap before the window,
// which then carries the parabola's left side.
void first_path_tap0(Bench& b) {
  Host h(b);
  h.init();
  for (int shot = 0; shot < kEdgeShots; shot++) {
    Shot x;
    x.desc = beacon(128, shot % 2, 128, 12, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), shot % 2);
    x.payload_seed = b.random();
    double ppm = shot == kEdgeShots - 1 ? -40.0 : 0.0;
    x.air.carrier_ppm = ppm;
    x.air.clock_ppm = ppm;
    x.air.tau = shot < 2 ? tau_for_peak(b, x.desc, x.open_to_first, kSampleUnits - kEdgeLean[shot]) : 64.0 * fraction(b);
    double angle = kTwoPi * fraction(b);
    x.air.paths = {al_channel::Path{0.0, {0.6 * std::cos(angle), 0.6 * std::sin(angle)}},
                   al_channel::Path{kEdgeSpacing, {1.0, 0.0}}};
    x.tolerance = kCleanLimit;
    char what[48];
    std::snprintf(what, sizeof what, "tap 0, shot %d, %+.0f ppm", shot, ppm);
    Seen s = shoot(h, x, what);
    if (s.r.valid && s.r.status == AL_RX_OK)
      b.note("%s: first-path index %d, peak %d, timestamp checked within %.0f units of the first path", what,
             s.r.fp_index, s.r.peak, kCleanLimit);
    else
      b.fail("%s: beacon not received", what);
  }
  h.figures().print("tap 0");
}

// A clean path is alone through lock and the estimate, so the window starts 4 taps before it. A
// later path 27 samples on (rake tap 31) appears with the first rake symbol, strong enough that the
// first stands at 0.6 of the reset first-path fraction against it, so the later path's arrival must
// give the timestamp. The first peaks lean toward the tap after the window. Pulse shape 1 is used
// because shape 0's sidelobe before its peak can reach half the reset fraction at these leans and
// start the window a tap or two early, which would put the later path outside it. With fade set,
// the later path is three times the first, which fades two symbols after the reload at 32. That
// keeps nine tenths of the rake output, and the beacon must still be received. Its arrivals are
// drawn, so that it does not repeat the lean of the timing shots.
void first_path_tap31(Bench& b, bool fade_first) {
  Host h(b);
  h.init();
  double fp = static_cast<double>((AL_RX_W_CIR_RESET & AL_RX_W_CIR_FP_MASK) >> AL_RX_W_CIR_FP_SHIFT) / 256.0;
  double later_gain = fade_first ? 3.0 : 1.0 / (0.6 * fp);
  for (int shot = 0; shot < kEdgeShots; shot++) {
    Shot x;
    x.desc = beacon(128, shot % 2, 128, 12, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 1);
    x.payload_seed = b.random();
    double ppm = shot == kEdgeShots - 1 ? 40.0 : 0.0;
    x.air.carrier_ppm = ppm;
    x.air.clock_ppm = ppm;
    bool lean = shot < 2 && !fade_first;
    x.air.tau = lean ? tau_for_peak(b, x.desc, x.open_to_first, kEdgeLean[shot]) : 64.0 * fraction(b);
    double angle = kTwoPi * fraction(b);
    al_channel::Path later{kEdgeSpacing, {later_gain * std::cos(angle), later_gain * std::sin(angle)}};
    later.early_chips = SIZE_MAX;
    later.early_scale = 0.0;
    x.air.paths = {al_channel::Path{0.0, {1.0, 0.0}}, later};
    x.check_timestamp = false;

    // Bring in the later path with the first rake symbol, and fade the first after the first reload
    int appear = -1;
    int fade = -1;
    x.at_lock = [&](ChannelSource& source, double lock_time) {
      double lock = preamble_position(source, lock_time, 0.0);
      double first_rake = lock + kLockToFirstRake;
      appear = static_cast<int>(std::ceil(first_rake - kEdgeSpacing / kSymbolUnits));
      size_t per_symbol = static_cast<size_t>(kChipsPerSymbol);
      source.channel().set_path_chips(1, per_symbol * static_cast<size_t>(appear), 0.0, SIZE_MAX, 1.0);
      if (fade_first) {
        fade = static_cast<int>(std::ceil(first_rake + kFirstReload + 2));
        source.channel().set_path_chips(0, 0, 1.0, per_symbol * static_cast<size_t>(fade), 0.0);
      }
      b.note("lock at preamble symbol %.2f: later path at %.2f times the first from its preamble symbol %d", lock,
             later_gain, appear);
      if (fade_first) b.note("first path faded from preamble symbol %d", fade);
    };
    char what[48];
    std::snprintf(what, sizeof what, "tap 31, shot %d, %+.0f ppm", shot, ppm);
    Seen s = shoot(h, x, what);
    if (appear < 0) continue;
    if (fade + 16 >= x.desc.preamble_len)
      b.fail("%s: premise: the first path fades at symbol %d, too late for the window sum", what, fade);
    if (!s.r.valid || s.r.status != AL_RX_OK) {
      b.fail("%s: beacon not received", what);
      continue;
    }

    // Timestamp against the later path's arrival
    double expect = path_arrival(*s.source, kEdgeSpacing) - static_cast<double>(s.w.cfg.antd);
    double whole = std::floor(expect);
    double error = static_cast<double>(time_diff(s.r.ts, wrap(static_cast<int64_t>(whole)))) - (expect - whole);
    b.note("%s: timestamp %.2f units from the later path's arrival, first-path index %d, peak %d", what, error,
           s.r.fp_index, s.r.peak);
    if (std::fabs(error) > kCleanLimit)
      b.fail("%s: timestamp 0x%010" PRIx64 " is %.2f units from the arrival on the path at rake tap 31, more than %.0f",
             what, s.r.ts, error, kCleanLimit);
  }
}

// Cases: the phase loop against a carrier that steps after the estimate

// Two beacons in the hardest mode at 8 dB whose carrier offset steps by +turns and then -turns per
// symbol right after the first estimate's symbols, so the loop starts exactly that far from the
// carrier, and a phase carried over from the estimate would be off by the step times the symbols
// up to the first rake symbol. The clock keeps its offset.
void loop_pull(Bench& b, double turns) {
  Host h(b);
  h.init();
  for (int shot = 0; shot < 2; shot++) {
    Shot x;
    x.desc = beacon(kHardChips, kHardBurst, 128, 20, static_cast<int>(b.random() % 18), sfd_at_least(b, 3),
                    seed_of(b), shot);
    x.air.tau = 64.0 * fraction(b);
    x.air.carrier_ppm = 30.0 * (2.0 * fraction(b) - 1.0);
    x.air.clock_ppm = x.air.carrier_ppm;
    x.air.carrier_phase = kTwoPi * fraction(b);
    x.air.noise = true;
    x.air.ebn0_db = 8.0;
    x.air.seed = b.random();
    x.payload_seed = b.random();
    x.open_to_first = static_cast<int64_t>((1.2 + 0.6 * fraction(b)) * kSym);
    x.tolerance = 64.0;
    x.watch_extra = static_cast<uint64_t>((kAcqSymbols + kSfdLimitSymbols + 40) * kSym / kUnitsPerCycle);
    b.set_watchdog(static_cast<uint64_t>(2 * (128 + kAcqSymbols + kSfdLimitSymbols + 200) * kSym / kUnitsPerCycle));
    double step = (shot ? -turns : turns) / kTurnsPerPpm;
    double step_at = -1.0;
    x.at_lock = [&](ChannelSource& source, double lock_time) {
      double lock = preamble_position(source, lock_time, 0.0);
      step_at = lock + kLockToEstimateEnd;
      source.channel().set_carrier_step(step, path_true_time(source, step_at, 0.0));
      b.note("lock at preamble symbol %.2f: carrier steps by %+.3f ppm (%+.3f turns a symbol) at preamble symbol %.2f",
             lock, step, step * kTurnsPerPpm, step_at);
    };
    char what[48];
    std::snprintf(what, sizeof what, "loop %+.2f turns", step * kTurnsPerPpm);
    Seen s = shoot(h, x, what);
    if (step_at < 0.0) continue;
    if (step_at > x.desc.preamble_len) b.fail("%s: premise: the step at symbol %.2f lies past the preamble", what, step_at);
    double after = (x.air.carrier_ppm + step) * kTurnsPerPpm * (1.0 + x.air.clock_ppm * 1e-6);
    if (s.r.valid && s.r.status == AL_RX_OK)
      b.note("%s: record carrier offset %d (%.4f turns), channel %.4f before the step and %.4f after", what, s.r.cfo,
             s.r.cfo / 4096.0, x.air.carrier_ppm * kTurnsPerPpm, after - std::floor(after + 0.5));
    else
      b.fail("%s: beacon not received", what);
  }
  h.figures().print("loop");
}

}  // namespace

void add_lock_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers) {
    list.push_back({name, std::move(run), covers, 0});
  };
  add("late_lock_87", [](Bench& b) { late_lock(b, false); }, "row 23");
  add("late_lock_87_8db", [](Bench& b) { late_lock(b, true); }, "row 23");
  add("cut_before_reload_8db", [](Bench& b) { cut_at_reload(b, -6); }, "row 24");
  add("cut_at_reload_8db", [](Bench& b) { cut_at_reload(b, 0); }, "row 24");
  add("cut_after_reload_8db", [](Bench& b) { cut_at_reload(b, 6); }, "row 24");
  add("first_path_tap_0", first_path_tap0, "");
  add("first_path_tap_31", [](Bench& b) { first_path_tap31(b, false); }, "");
  add("lost_partial_fade", [](Bench& b) { first_path_tap31(b, true); }, "");
  add("loop_step_0p03", [](Bench& b) { loop_pull(b, 0.03); }, "row 22");
  add("loop_step_0p06", [](Bench& b) { loop_pull(b, 0.06); }, "row 22");
}

}  // namespace rxtb
