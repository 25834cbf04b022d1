// Receiver link figures in noise

#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>

#include "rx_cases.h"

namespace rxtb {

namespace {

// The 512-chip 124.8 MHz mode, whose acquisition is the weakest
constexpr int kEdgeMode = 1;

// T_open this far ahead of now leaves room for the configuration writes and the full lead
constexpr int64_t kOpenAhead = 200 * kUnitsPerCycle;

// Two-path beacons: the first path's amplitude against the later one's
constexpr double kFirstPathGain = 0.5;

// Seed tags of the beacon sets
constexpr uint64_t kTagAwgn = 0;
constexpr uint64_t kTagTwoPath = 1;
constexpr uint64_t kTagEdge = 2;
constexpr uint64_t kTagCurve = 3;
constexpr uint64_t kTagLong = 4;

// Preamble lengths of the link beacons
constexpr int kPreamble = 128;
constexpr int kLongPreamble = 1024;

// Long-preamble beacons take polarity bytes of this distance or more
constexpr int kLongDistance = 3;

// Where the SFD was taken against the true one, as the BEACON line gives it
enum SfdOutcome {
  kSfdRight = 0,     // the record's timestamp on the true SFD
  kSfdEarly = 1,     // a whole number of symbols before it
  kSfdLate = 2,      // after it
  kSfdMissed = 3,    // no SFD, and the window ended after the true SFD had passed
  kSfdLost = 4,      // no SFD, SFD_TIMEOUT before the true SFD ended
  kSfdUnlocked = 5,  // TIMEOUT
  kSfdOther = 6,     // any other end without an SFD
};

// Bytes of each distance over the 255 legal bytes, and two bytes of distance 4
constexpr int kDistanceCounts[5] = {0, 36, 91, 105, 23};

// What one beacon of a set is
struct Draw {
  const char* set = "awgn";
  uint64_t seed = 0;
  int mode = 0;  // 0: 512 chips 62.4 MHz, 1: 512 chips 124.8 MHz, 2: 128 chips 62.4 MHz, 3: 128 chips 124.8 MHz
  double ebn0_db = 8.0;
  int preamble = kPreamble;
  bool ppm_fixed = false;
  double ppm = 0.0;
  bool two_path = false;
  int min_distance = 0;  // least SFD distance of the drawn byte
};

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

Placement place_soon(Bench& b, int64_t open_to_first) {
  Placement p;
  p.t_open = b.now() + kOpenAhead;
  p.t_first = p.t_open + open_to_first;
  return p;
}

// One beacon in noise, start to record, and one BEACON line for the runner. A frame error is
// any record but OK, or an OK record with a PSDU that differs from the one sent.
void link_beacon(Host& h, const LinkOptions& o, const Draw& draw) {
  Bench& b = h.bench();
  auto start = std::chrono::steady_clock::now();
  std::mt19937_64 rng(al_channel::splitmix64(draw.seed));
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  Beacon x;
  x.desc = beacon(draw.mode < 2 ? 512 : 128, draw.mode % 2, draw.preamble, 20, static_cast<int>(rng() % 18),
                  static_cast<uint8_t>(1 + rng() % 255), static_cast<uint16_t>(1 + rng() % 0x7FFF));
  while (sfd_distance(x.desc.sfd) < draw.min_distance) x.desc.sfd = static_cast<uint8_t>(1 + rng() % 255);
  double ppm = uniform(-40.0, 40.0);
  if (draw.ppm_fixed) ppm = draw.ppm;
  x.air.tau = uniform(0.0, 64.0);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.air.carrier_phase = uniform(0.0, kTwoPi);
  x.air.noise = true;
  x.air.ebn0_db = draw.ebn0_db;
  x.air.seed = rng();
  x.open_to_first = static_cast<int64_t>(uniform(1.0, 8.0) * kSym);
  x.payload_seed = rng();
  if (draw.two_path) {
    // The first path at half the later one, 5 to 25 samples before it, inside the rake window
    double angle = uniform(0.0, kTwoPi);
    x.air.paths = {al_channel::Path{0.0, {kFirstPathGain * std::cos(angle), kFirstPathGain * std::sin(angle)}},
                   al_channel::Path{uniform(160.0, 800.0), {1.0, 0.0}}};
  }

  Placement p = place_soon(b, x.open_to_first);
  auto source = source_at(b, x.desc, x.payload_seed, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.acq = o.acq;
  if (o.cir != 0) c.cir = o.cir;
  Window w = h.start(c);
  h.watch(w, end_limit(b, *source) + 1100 * kSym / kUnitsPerCycle);

  Expect e;
  e.status = -1;
  e.beacon = source;
  e.soft = true;
  e.timestamp_tolerance = 64.0;
  int psdu_before = h.figures().psdu_errors;
  Record r;
  h.finish(w, e, &r);
  bool psdu_good = h.figures().psdu_errors == psdu_before;

  // Timestamp against the true arrival, for a received beacon
  std::string timestamp = "-";
  if (r.valid && r.status == AL_RX_OK) {
    double expect = source->to_bench_rx(source->truth().arrival_rx) - static_cast<double>(c.antd);
    double whole = std::floor(expect);
    double error = static_cast<double>(time_diff(r.ts, wrap(static_cast<int64_t>(whole)))) - (expect - whole);
    char text[32];
    std::snprintf(text, sizeof text, "%.2f", error);
    timestamp = text;
  }

  // The SFD against the true one: the timestamp's whole symbols where one was found, else the
  // window's end against the end of the true SFD
  int outcome = kSfdOther;
  double sfd_end = source->to_bench_rx(source->truth().arrival_rx);
  if (r.valid && w.saw(kPhaseData)) {
    double expect = sfd_end - static_cast<double>(c.antd);
    double whole = std::floor(expect);
    double error = static_cast<double>(time_diff(r.ts, wrap(static_cast<int64_t>(whole)))) - (expect - whole);
    long symbols = std::lround(error / kSymbolUnits);
    outcome = symbols == 0 ? kSfdRight : symbols < 0 ? kSfdEarly : kSfdLate;
  } else if (r.valid && r.status == AL_RX_SFD_TIMEOUT) {
    outcome = static_cast<double>(b.time_of(w.c_e)) < sfd_end ? kSfdLost : kSfdMissed;
  } else if (r.valid && r.status == AL_RX_TIMEOUT) {
    outcome = kSfdUnlocked;
  }

  // Lock from the first preamble symbol inside the window, as STATUS shows it
  std::string acquire = "-";
  if (w.saw(kPhaseSfd)) {
    double first = h.first_symbol_in_window(w, *source);
    double symbols = (static_cast<double>(b.time_of(w.first(kPhaseSfd) - 1)) - first) / kSymbolUnits;
    char text[32];
    std::snprintf(text, sizeof text, "%.1f", symbols);
    acquire = text;
  }

  // Window end after the ADC word of the last chip, where the window ran to the decoders
  std::string gap = "-";
  bool decoded = r.valid && (r.status == AL_RX_OK || r.status == AL_RX_CRC_ERROR);
  if (w.ended && (w.saw(kPhaseDecode) || decoded)) {
    double last_chip = source->to_bench_rx(source->truth().last_chip_rx);
    uint64_t c_word = b.cycle_at(static_cast<double>(b.word_grid(static_cast<int64_t>(std::floor(last_chip)))));
    gap = std::to_string(static_cast<int64_t>(w.c_e) - static_cast<int64_t>(c_word));
  }

  // A window whose own record could not be read counts as a frame error
  const char* status = r.valid ? status_name(r.status) : "NONE";
  std::printf("BEACON %s %.1f %d %.2f %s %d %s %s %s %.2f %d %d %d %d %d %d\n", draw.set, draw.ebn0_db, draw.mode, ppm,
              status, psdu_good ? 1 : 0, acquire.c_str(), timestamp.c_str(), gap.c_str(), seconds_since(start),
              r.valid && r.status == AL_RX_OK ? r.corrections : 0, x.desc.psdu_len, r.valid ? r.length : 0,
              x.desc.sfd, sfd_distance(x.desc.sfd), outcome);
  if (!r.valid || r.status != AL_RX_OK || !psdu_good)
    b.note("%s beacon, %s at %.1f ppm: %s%s", draw.set, mode_name(x.desc), ppm, status, psdu_good ? "" : ", PSDU wrong");
  std::fflush(stdout);
}

// A window of 100 us on noise alone must end TIMEOUT
void link_noise(Host& h, const LinkOptions& o, uint64_t index) {
  Bench& b = h.bench();
  auto start = std::chrono::steady_clock::now();
  Air air;
  air.send_frame = false;
  air.noise = true;
  air.ebn0_db = o.ebn0_db;
  air.seed = al_channel::splitmix64(index + 0x5EED);
  int mode = static_cast<int>(index % 4);
  auto source = source_at(b, beacon(mode < 2 ? 512 : 128, mode % 2, 128, 20, 0, 1, 1), 1, place_soon(b, 0), air);
  b.set_source(source);
  WindowConfig c;
  c.code = static_cast<int>(index % 18);
  c.timeout = 3194880;  // 100 us
  c.acq = o.acq;
  if (o.cir != 0) c.cir = o.cir;
  Window w = h.start(c);
  h.watch(w, w.c_t + 1100 * kSym / kUnitsPerCycle);
  Expect e;
  e.status = -1;
  e.soft = true;
  Record r;
  h.finish(w, e, &r);
  const char* status = r.valid ? status_name(r.status) : "NONE";
  std::printf("NOISE %" PRIu64 " %d %s %.2f\n", index, mode, status, seconds_since(start));
  if (!r.valid || r.status != AL_RX_TIMEOUT) b.note("noise window %" PRIu64 " ended %s", index, status);
  std::fflush(stdout);
}

// Time and cycles of one set in this shard
class SetClock {
 public:
  SetClock(Bench& b, const char* name) : b_(b), name_(name), start_(std::chrono::steady_clock::now()), cycle_(b.cycle()) {
    std::printf("set %s\n", name);
    std::fflush(stdout);
  }
  void done(int count) {
    double seconds = seconds_since(start_);
    uint64_t cycles = b_.cycle() - cycle_;
    std::printf("SET %s %d %.1f %" PRIu64 "\n", name_, count, seconds, cycles);
    std::printf("set %s: %d in %.1f s, %" PRIu64 " cycles, %.0f cycles a second\n", name_, count, seconds, cycles,
                seconds > 0 ? static_cast<double>(cycles) / seconds : 0.0);
    std::fflush(stdout);
  }

 private:
  Bench& b_;
  const char* name_;
  std::chrono::steady_clock::time_point start_;
  uint64_t cycle_;
};

// Every index of count that falls on this shard, with a progress line now and then
template <class Run>
int for_shard(const LinkOptions& o, int count, const char* name, Run run) {
  int done = 0;
  for (int i = o.shard; i < count; i += o.shards) {
    run(static_cast<uint64_t>(i));
    done++;
    if (done % 10 == 0) {
      std::printf("  %s: %d done\n", name, done);
      std::fflush(stdout);
    }
  }
  return done;
}

}  // namespace

int sfd_distance(uint8_t sfd) {
  // Polarity at position -1 (the preamble symbol before the SFD) to 7 of the pattern moved later
  auto polarity = [sfd](int position, int later) {
    int k = position - later;
    return k >= 0 && k < 8 && ((sfd >> k) & 1) ? -1 : 1;
  };

  // Moved eight symbols later the pattern leaves the bare preamble, and -1 everywhere is the
  // preamble seen through a loop that slipped by half a turn
  int best = 9;
  for (int later = 1; later <= 8; later++) {
    int differ = 0;
    for (int position = -1; position < 8; position++) differ += polarity(position, 0) != polarity(position, later);
    best = std::min(best, differ);
  }
  int negated = 0;
  for (int position = -1; position < 8; position++) negated += polarity(position, 0) != -1;
  return std::min(best, negated);
}

int run_link(Bench& b, const LinkOptions& o) {
  auto start = std::chrono::steady_clock::now();
  std::printf("link shard %d of %d: W_ACQ 0x%08x, W_CIR 0x%08x\n", o.shard, o.shards, o.acq,
              o.cir != 0 ? o.cir : AL_RX_W_CIR_RESET);
  Host h(b);
  h.init();

  // The distance rule against the counts of the receiver plan
  int counts[5] = {};
  for (int sfd = 1; sfd < 256; sfd++) counts[sfd_distance(static_cast<uint8_t>(sfd))]++;
  std::printf("SFD distance: %d, %d, %d and %d bytes of distance 1 to 4, 0x17 and 0x1B of distance %d and %d\n",
              counts[1], counts[2], counts[3], counts[4], sfd_distance(0x17), sfd_distance(0x1B));
  for (int d = 1; d <= 4; d++) {
    if (counts[d] != kDistanceCounts[d]) b.fail("%d bytes of SFD distance %d, expected %d", counts[d], d, kDistanceCounts[d]);
  }
  if (counts[0] != 0 || sfd_distance(0x17) != 4 || sfd_distance(0x1B) != 4) b.fail("SFD distance rule off its known bytes");

  if (!o.curve.empty()) {
    // Curve points, each over every mode; the shards take the beacons of all points in turn
    SetClock clock(b, "curve");
    int total = static_cast<int>(o.curve.size()) * o.beacons;
    int done = for_shard(o, total, "curve", [&](uint64_t i) {
      Draw d;
      d.set = "curve";
      size_t point = static_cast<size_t>(i) / static_cast<size_t>(o.beacons);
      uint64_t k = i % static_cast<uint64_t>(o.beacons);
      d.ebn0_db = o.curve[point];
      d.mode = static_cast<int>(k % 4);
      d.seed = ((static_cast<uint64_t>(std::lround(d.ebn0_db * 10.0)) & 0xFFFF) << 40) + 8 * k + kTagCurve;
      link_beacon(h, o, d);
    });
    clock.done(done);
  } else {
    SetClock awgn(b, "awgn");
    int done = for_shard(o, o.beacons, "awgn", [&](uint64_t i) {
      Draw d;
      d.mode = o.mode >= 0 ? o.mode : static_cast<int>(i % 4);
      d.ebn0_db = o.ebn0_db;
      d.ppm_fixed = o.ppm_fixed;
      d.ppm = o.ppm;
      d.seed = 8 * i + kTagAwgn;
      link_beacon(h, o, d);
    });
    awgn.done(done);

    // The edge mode at exactly +40 and -40 ppm, in alternation
    SetClock edge(b, "edge");
    done = for_shard(o, 2 * o.edge, "edge", [&](uint64_t i) {
      Draw d;
      d.set = "edge";
      d.mode = kEdgeMode;
      d.ebn0_db = o.ebn0_db;
      d.ppm_fixed = true;
      d.ppm = i % 2 ? -40.0 : 40.0;
      d.seed = 8 * i + kTagEdge;
      link_beacon(h, o, d);
    });
    edge.done(done);

    // Long preambles in the edge mode, offsets across +-40 ppm, bytes of distance 3 or more
    SetClock long_set(b, "long");
    done = for_shard(o, o.long_beacons, "long", [&](uint64_t i) {
      Draw d;
      d.set = "long";
      d.mode = kEdgeMode;
      d.ebn0_db = o.ebn0_db;
      d.preamble = kLongPreamble;
      d.min_distance = kLongDistance;
      d.seed = 8 * i + kTagLong;
      link_beacon(h, o, d);
    });
    long_set.done(done);

    SetClock two(b, "two_path");
    done = for_shard(o, o.two_path, "two_path", [&](uint64_t i) {
      Draw d;
      d.set = "two_path";
      d.mode = o.mode >= 0 ? o.mode : static_cast<int>(i % 4);
      d.ebn0_db = 10.0;
      d.two_path = true;
      d.seed = 8 * i + kTagTwoPath;
      link_beacon(h, o, d);
    });
    two.done(done);

    SetClock noise(b, "noise");
    done = for_shard(o, o.noise_windows, "noise", [&](uint64_t i) { link_noise(h, o, i); });
    noise.done(done);
  }

  // The line that tells the runner this shard finished
  double seconds = seconds_since(start);
  std::printf("LINK done shard %d seconds %.0f cycles %" PRIu64 " failures %d\n", o.shard, seconds, b.cycle(),
              b.failures());
  h.figures().print("link");
  return b.failures();
}

}  // namespace rxtb
