// Receiver top-level directed cases

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "rx_cases.h"

namespace rxtb {

// Beacon descriptors

al::Desc beacon(int chips, int burst, int preamble, int psdu, int code, uint8_t sfd, uint16_t seed, int shape) {
  al::Desc d;
  d.timing = al::kAtTime;
  d.sym_len = chips == 512 ? al::kSym512 : al::kSym128;
  d.burst_mode = burst;
  d.preamble_len = preamble;
  d.psdu_len = psdu;
  d.code_index = code;
  d.sfd = sfd;
  d.scr_seed = seed;
  d.shape = shape;
  return d;
}

const char* mode_name(const al::Desc& d) {
  static char text[64];
  std::snprintf(text, sizeof text, "L=%d %s R=%d P=%d code %d SFD 0x%02x shape %d", d.sym_len == al::kSym512 ? 512 : 128,
                d.burst_mode ? "124.8MHz" : "62.4MHz", d.preamble_len, d.psdu_len, d.code_index, d.sfd, d.shape);
  return text;
}

Placement place(Bench& b, int64_t open_to_first) {
  Placement p;
  p.t_open = b.now() + kLeadTime;
  p.t_first = p.t_open + open_to_first;
  return p;
}

std::shared_ptr<ChannelSource> source_at(Bench& b, const al::Desc& d, uint64_t payload_seed, const Placement& p,
                                         const Air& air) {
  int64_t adc_start = b.word_grid(p.t_open - 2 * kSym);
  return make_beacon(d, payload_bytes(payload_seed, 1024), static_cast<uint8_t>(payload_seed), p.t_first, adc_start,
                     air);
}

// Window that opens at the placement, with a timeout that leaves room to lock
WindowConfig window_at(const al::Desc& d, const Placement& p, int64_t open_to_first) {
  WindowConfig c = config_for(d);
  c.at_time = true;
  c.t_open = p.t_open;
  c.lead = kLead;
  c.timeout = static_cast<uint32_t>(std::max<int64_t>(open_to_first, 0) + 90 * kSym);
  return c;
}

double sample_phase(const Bench& b, double time) {
  double offset = time - static_cast<double>(b.adc_phase());
  return offset - kSampleUnits * std::floor(offset / kSampleUnits);
}

uint64_t end_limit(Bench& b, const ChannelSource& s) {
  return b.cycle_at(s.to_bench_rx(s.truth().signal_end_rx)) + kRecordLatencyMax + 4000;
}

Window receive(Host& h, const Beacon& beacon, std::shared_ptr<ChannelSource>* out) {
  Bench& b = h.bench();
  Placement p = place(b, beacon.open_to_first);
  auto source = source_at(b, beacon.desc, beacon.payload_seed, p, beacon.air);
  if (out) *out = source;
  b.set_source(source);
  WindowConfig c = window_at(beacon.desc, p, beacon.open_to_first);
  c.antd = beacon.antd;
  if (beacon.cir != 0) c.cir = beacon.cir;
  b.note("beacon %s, tau %.3f, arrival %.3f units after an ADC sample, carrier %.1f ppm, clock %.1f ppm",
         mode_name(beacon.desc), beacon.air.tau, sample_phase(b, source->to_bench_rx(source->truth().arrival_rx)),
         beacon.air.carrier_ppm, beacon.air.clock_ppm);
  Window w = h.start(c);
  if (!w.taken) return w;
  h.watch(w, end_limit(b, *source));
  Expect e;
  e.status = beacon.status;
  e.beacon = source;
  h.finish(w, e);
  return w;
}

double fraction(Bench& b) { return std::uniform_real_distribution<double>(0.0, 1.0)(b.rng()); }

uint16_t seed_of(Bench& b) { return static_cast<uint16_t>(1 + b.random() % 0x7FFF); }

uint8_t sfd_of(Bench& b) { return static_cast<uint8_t>(1 + b.random() % 255); }

namespace {

// Cases: clean channel

void clean_mode(Bench& b, int chips, int burst) {
  Host h(b);
  h.init();
  for (int frame = 0; frame < 2; frame++) {
    Beacon x;
    x.desc = beacon(chips, burst, 128, frame ? 20 : 7, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), frame);
    x.air.tau = 100.0 * fraction(b);
    x.air.carrier_phase = 6.283 * fraction(b);
    x.antd = static_cast<uint16_t>(frame ? 16436 : 0);
    x.payload_seed = b.random();
    receive(h, x);
  }
  h.figures().print("clean");
}

void codes(Bench& b, int first) {
  Host h(b);
  h.init();
  for (int code = first; code < first + 3; code++) {
    Beacon x;
    x.desc = beacon(128, code % 2, 128, 0, code, sfd_of(b), seed_of(b), (code / 2) % 2);
    x.air.tau = 64.0 * fraction(b);
    x.open_to_first = -40 * kSym - static_cast<int64_t>(b.random() % 30000);
    x.payload_seed = b.random();
    receive(h, x);
  }
  h.figures().print("codes");
}

void sfd_patterns(Bench& b, const std::vector<uint8_t>& patterns) {
  Host h(b);
  h.init();
  for (uint8_t sfd : patterns) {
    Beacon x;
    x.desc = beacon(128, 1, 128, 0, static_cast<int>(b.random() % 18), sfd, seed_of(b), sfd & 1);
    x.air.tau = 64.0 * fraction(b);
    x.open_to_first = -30 * kSym;
    receive(h, x);
  }
  h.figures().print("SFD patterns");
}

// Arrival phases: the RMARKER arrives first, first + 8, ... units after an ADC sample, plus a
// fraction of a unit, so that eight cases cover all 32 units of a sample
void arrival_sweep(Bench& b, int first) {
  Host h(b);
  h.init();
  for (int k = 0; k < 4; k++) {
    int residue = first + 8 * k;
    Beacon x;
    x.desc = beacon(128, k % 2, 128, 0, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), (k / 2) % 2);
    x.open_to_first = -60 * kSym;

    // The delay that puts the arrival on the residue
    Placement p = place(b, x.open_to_first);
    double base = sample_phase(b, static_cast<double>(p.t_first + static_cast<int64_t>(al::frame_span_units(x.desc))));
    double shift = static_cast<double>(residue) - base;
    x.air.tau = shift - kSampleUnits * std::floor(shift / kSampleUnits) + fraction(b) / 16.0;
    receive(h, x);
  }
  h.figures().print("arrival sweep");
}

// Offsets at the limits, for both burst modes of one rate
void offsets(Bench& b, int chips, double carrier, double clock) {
  Host h(b);
  h.init();
  for (int mode = 0; mode < 2; mode++) {
    Beacon x;
    x.desc = beacon(chips, mode, 128, 12, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), mode);
    x.air.tau = 64.0 * fraction(b);
    x.air.carrier_ppm = carrier;
    x.air.clock_ppm = clock;
    x.air.carrier_phase = 6.283 * fraction(b);
    x.payload_seed = b.random();
    receive(h, x);
  }
  h.figures().print("offsets");
}

void psdu_length(Bench& b, int chips, int burst, int length, double ppm) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(chips, burst, 128, length, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b));
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.payload_seed = b.random();
  receive(h, x);
  h.figures().print("PSDU length");
}

// Long preambles and windows that open before the frame or inside its preamble
void preamble_1024_before(Bench& b) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(128, 1, 1024, 12, 5, 0x3C, 0x1234);
  x.open_to_first = 6 * kSym;
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_ppm = 40.0;
  x.air.clock_ppm = 40.0;
  receive(h, x);
  h.figures().print("1024-symbol preamble");
}

void window_mid_preamble(Bench& b) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(128, 0, 1024, 12, 11, 0x81, 0x2222);
  x.open_to_first = -900 * kSym - 12345;
  x.air.tau = 64.0 * fraction(b);
  receive(h, x);

  // The shortest beacon preamble, opened with 66 symbols left before the SFD
  Beacon y;
  y.desc = beacon(512, 1, 128, 6, 2, 0x10, 0x0101);
  y.open_to_first = -62 * kSym - 777;
  y.air.tau = 64.0 * fraction(b);
  receive(h, y);
  h.figures().print("mid-preamble windows");
}

void phr_only(Bench& b) {
  Host h(b);
  h.init();
  for (int mode = 0; mode < 2; mode++) {
    Beacon x;
    x.desc = beacon(mode ? 128 : 512, mode, 128, 0, 7 + mode, 0xA0, seed_of(b));
    x.air.tau = 64.0 * fraction(b);
    x.open_to_first = -20 * kSym;
    receive(h, x);
  }
  h.figures().print("PHR only");
}

// Two paths in a clean channel: the timestamp follows the earliest path, also when it is the weaker
void two_path_clean(Bench& b) {
  Host h(b);
  h.init();
  const al_channel::Path second[] = {{320.0, {0.0, 0.7}}, {150.0, {-1.6, 0.8}}};
  for (int k = 0; k < 2; k++) {
    Beacon x;
    x.desc = beacon(k ? 128 : 512, k, 128, 10, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), k);
    x.air.tau = 64.0 * fraction(b);
    x.air.paths = {al_channel::Path{0.0, {1.0, 0.0}}, second[k]};
    x.open_to_first = -50 * kSym;
    receive(h, x);
  }
  h.figures().print("two paths");
}

// Pulse shape 0 where its sidelobe before the peak is largest (up to 0.124 of the peak at the
// ADC's sample phases), which a first-path fraction below it takes for the first path
void first_path_shape0(Bench& b) {
  Host h(b);
  h.init();
  for (int k = 0; k < 2; k++) {
    Beacon x;
    x.desc = beacon(128, k, 128, 0, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 0);
    x.air.tau = 8.0 + 16.0 * k + fraction(b);
    x.open_to_first = -60 * kSym;
    receive(h, x);
  }
  h.figures().print("first path of shape 0");
}

// Time and ADC variants
void time_wrap(Bench& b) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(128, 0, 128, 10, 9, 0x42, 0x0F0F);
  x.air.tau = 17.25;
  x.antd = 0xFFFF;
  receive(h, x);
  h.figures().print("time wrap");
}

void gated_adc(Bench& b) {
  Host h(b);
  h.init();
  b.set_adc_gated(true, kLead - 8);
  Beacon x;
  x.desc = beacon(512, 0, 128, 9, 14, 0x66, 0x4321);
  x.air.tau = 33.5;
  receive(h, x);
  h.figures().print("gated ADC");
}

// Self-check of the bench's frame composer and its signal against the channel model
void composer_check(Bench& b) {
  int checked = 0;
  for (int mode = 0; mode < 4; mode++) {
    al::Desc d = beacon(mode < 2 ? 512 : 128, mode % 2, 24 + mode, mode == 3 ? 0 : 30 + 40 * mode, 3 * mode + 1,
                        sfd_of(b), seed_of(b));
    auto txbuf = payload_bytes(static_cast<uint64_t>(mode), 1024);
    std::vector<int8_t> reference = al::frame_chips(d, txbuf.data(), 7);
    Composed c;
    c.desc = d;
    c.phr_bits = al::phr_bits(d);
    c.phr_chips = 512;
    c.payload_chips = mode < 2 ? 512 : 128;
    c.psdu = al::psdu_bytes(d, txbuf.data(), 7);
    std::vector<int8_t> chips = compose_chips(c);
    if (chips != reference) {
      size_t first = 0;
      while (first < std::min(chips.size(), reference.size()) && chips[first] == reference[first]) first++;
      b.fail("composer mode %d: %zu chips against the model's %zu, first difference at chip %zu", mode, chips.size(),
             reference.size(), first);
    }

    // The composed signal equals the channel's for the same chips
    Air air;
    air.tau = 12.375;
    air.carrier_ppm = 23.0;
    air.clock_ppm = -17.0;
    air.carrier_phase = 1.0;
    air.paths = {al_channel::Path{0.0, {1.0, 0.0}}, al_channel::Path{70.0, {0.3, -0.4}}};
    auto plain = make_beacon(d, txbuf, 7, 1 << 22, 1 << 20, air);
    auto composed = make_beacon(d, txbuf, 7, 1 << 22, 1 << 20, air);
    composed->replace_chips(chips, composed->truth().t_first);
    for (int64_t m = 0; m < 40000; m += 37) {
      int64_t time = (1 << 20) + 160 * m;
      AdcWord i1, q1, i2, q2;
      plain->word(time, i1, q1);
      composed->word(time, i2, q2);
      if (i1 != i2 || q1 != q2) {
        b.fail("composer mode %d: word at %" PRId64 " differs from the channel's", mode, time);
        break;
      }
      checked++;
    }
  }
  b.note("%d words compared", checked);
}

}  // namespace

std::vector<Case> directed_cases() {
  std::vector<Case> list;
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers,
                 int64_t time_base = 0) { list.push_back({name, std::move(run), covers, time_base}); };

  add("composer_check", composer_check, "");
  add("clean_512_62", [](Bench& b) { clean_mode(b, 512, 0); }, "row 14");
  add("clean_512_124", [](Bench& b) { clean_mode(b, 512, 1); }, "row 14");
  add("clean_128_62", [](Bench& b) { clean_mode(b, 128, 0); }, "row 14");
  add("clean_128_124", [](Bench& b) { clean_mode(b, 128, 1); }, "row 14");
  for (int first = 0; first < 18; first += 3) {
    add("codes_" + std::to_string(first) + "_" + std::to_string(first + 2), [first](Bench& b) { codes(b, first); }, "");
  }
  add("sfd_single_inverted", [](Bench& b) { sfd_patterns(b, {0x01, 0x80}); }, "");
  add("sfd_patterns", [](Bench& b) { sfd_patterns(b, {0xFE, 0xFF, 0x5A}); }, "");
  for (int first = 0; first < 8; first++) {
    add("arrival_sweep_" + std::to_string(first), [first](Bench& b) { arrival_sweep(b, first); }, "row 14");
  }
  for (int chips : {512, 128}) {
    std::string rate = std::to_string(chips);
    add("offsets_plus_40_" + rate, [chips](Bench& b) { offsets(b, chips, 40.0, 40.0); }, "row 13");
    add("offsets_minus_40_" + rate, [chips](Bench& b) { offsets(b, chips, -40.0, -40.0); }, "row 13");
    add("offsets_mixed_" + rate, [chips](Bench& b) { offsets(b, chips, 40.0, -40.0); }, "row 13");
  }
  add("preamble_1024_before", preamble_1024_before, "row 15");
  add("window_mid_preamble", window_mid_preamble, "");
  add("phr_only", phr_only, "");
  add("psdu_shortest", [](Bench& b) { psdu_length(b, 128, 0, 2, 0.0); }, "");
  add("psdu_42", [](Bench& b) { psdu_length(b, 512, 1, 42, 0.0); }, "");
  add("psdu_1023_plus_40", [](Bench& b) { psdu_length(b, 128, 1, 1023, 40.0); }, "");
  add("psdu_400_minus_40", [](Bench& b) { psdu_length(b, 128, 0, 400, -40.0); }, "");
  add("first_path_shape0", first_path_shape0, "row 14");
  add("two_path_clean", two_path_clean, "");
  add("time_wrap", time_wrap, "", (int64_t{1} << 40) - 3000 * kUnitsPerCycle);
  add("gated_adc", gated_adc, "");
  add_status_cases(list);
  add_host_cases(list);
  add_cover_cases(list);
  add_sync_cases(list);
  add_edge_cases(list);
  add_reset_cases(list);
  add_bus_cases(list);
  return list;
}

}  // namespace rxtb
