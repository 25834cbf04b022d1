// Receiver link figures in noise

#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "rx_cases.h"

namespace rxtb {

namespace {

struct Tally {
  int frames = 0;
  int errors = 0;
  int received = 0;
  int within_two = 0;
  double timestamp_max = 0.0;
  int other_records = 0;
};

// One beacon in noise: a frame error is any record but OK, or a PSDU that differs
void link_beacon(Host& h, const LinkOptions& o, uint64_t index, bool two_path, Tally& tally) {
  Bench& b = h.bench();
  std::mt19937_64 rng(al_channel::splitmix64(index * 2 + (two_path ? 1 : 0)));
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  int mode = o.mode >= 0 ? o.mode : static_cast<int>(index % 4);
  Beacon x;
  x.desc = beacon(mode < 2 ? 512 : 128, mode % 2, 128, 20, static_cast<int>(rng() % 18),
                  static_cast<uint8_t>(1 + rng() % 255), static_cast<uint16_t>(1 + rng() % 0x7FFF));
  double ppm = uniform(-40.0, 40.0);
  if (o.ppm_fixed) ppm = o.ppm;
  x.air.tau = uniform(0.0, 64.0);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.air.carrier_phase = uniform(0.0, 6.2831853);
  x.air.noise = true;
  x.air.ebn0_db = two_path ? 10.0 : o.ebn0_db;
  x.air.seed = rng();
  x.open_to_first = static_cast<int64_t>(uniform(1.0, 8.0) * kSym);
  x.payload_seed = rng();
  if (two_path) {
    // A second path within the rake window
    double angle = uniform(0.0, 6.2831853);
    double gain = uniform(0.3, 0.9);
    x.air.paths = {al_channel::Path{0.0, {1.0, 0.0}},
                   al_channel::Path{uniform(40.0, 800.0), {gain * std::cos(angle), gain * std::sin(angle)}}};
  }

  Placement p = place(b, x.open_to_first);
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
  int ts_before = h.figures().timestamp_misses;
  Record r;
  h.finish(w, e, &r);
  bool good = r.status == AL_RX_OK && h.figures().psdu_errors == psdu_before;
  tally.frames++;
  if (!good) tally.errors++;
  if (r.status == AL_RX_OK) {
    tally.received++;
    if (h.figures().timestamp_misses == ts_before) tally.within_two++;
  }
  if (!good) b.note("frame %" PRIu64 " %s: %s", index, mode_name(x.desc), status_name(r.status));
}

// A window of 100 us on noise alone must end TIMEOUT
void link_noise(Host& h, const LinkOptions& o, uint64_t index, Tally& tally) {
  Bench& b = h.bench();
  Air air;
  air.send_frame = false;
  air.noise = true;
  air.ebn0_db = o.ebn0_db;
  air.seed = al_channel::splitmix64(index + 0x5EED);
  auto source = source_at(b, beacon(index % 2 ? 128 : 512, static_cast<int>(index / 2 % 2), 128, 20, 0, 1, 1), 1,
                          place(b, 0), air);
  b.set_source(source);
  WindowConfig c;
  c.code = static_cast<int>(index % 18);
  c.timeout = 3194880;  // 100 us
  c.acq = o.acq;
  Window w = h.start(c);
  h.watch(w, w.c_t + 1100 * kSym / kUnitsPerCycle);
  Expect e;
  e.status = -1;
  e.soft = true;
  Record r;
  h.finish(w, e, &r);
  tally.frames++;
  if (r.status != AL_RX_TIMEOUT) {
    tally.other_records++;
    b.note("noise window %" PRIu64 " ended %s", index, status_name(r.status));
  }
}

}  // namespace

int run_link(Bench& b, const LinkOptions& o) {
  auto start = std::chrono::steady_clock::now();
  std::printf("link: W_ACQ 0x%08x, W_CIR 0x%08x\n", o.acq, o.cir != 0 ? o.cir : AL_RX_W_CIR_RESET);
  Host h(b);
  h.init();
  Tally awgn;
  Tally two;
  Tally noise;
  for (int i = o.shard; i < o.beacons; i += o.shards) {
    link_beacon(h, o, static_cast<uint64_t>(i), false, awgn);
    if (awgn.frames % 25 == 0) std::printf("  awgn: %d frames, %d errors\n", awgn.frames, awgn.errors);
  }
  for (int i = o.shard; i < o.two_path; i += o.shards) link_beacon(h, o, static_cast<uint64_t>(i), true, two);
  for (int i = o.shard; i < o.noise_windows; i += o.shards) link_noise(h, o, static_cast<uint64_t>(i), noise);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  // One line for the runner to sum
  std::printf("LINK awgn %d %d %d %d two_path %d %d noise %d %d seconds %.0f cycles %" PRIu64 "\n", awgn.frames,
              awgn.errors, awgn.received, awgn.within_two, two.frames, two.errors, noise.frames, noise.other_records,
              seconds, b.cycle());
  h.figures().print("link");
  return b.failures();
}

}  // namespace rxtb
