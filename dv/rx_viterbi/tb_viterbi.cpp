// Viterbi decoder testbench

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_rx_viterbi.h"
#include "verilated.h"
#include "viterbi_ref.h"
#include "../common/pair_bench.h"
#include "../cov/coverage_dump.h"

using pair_bench::pack_pair;
using viterbi_ref::Pair;

namespace {

constexpr uint64_t kWatchdogCycles = 40000000;
constexpr int kStallLimit = 5000;
constexpr int kPhrBits = 78;
constexpr int kMaxSymbols = 1564;
constexpr int kLatencyMax = 16;
constexpr int kLatencyRequired = 400;
constexpr int kMaxReports = 12;

// One section as driven and as expected
struct Section {
  int bits = 0;
  std::vector<uint8_t> sent;
  std::vector<Pair> pairs;
  std::vector<uint8_t> expect;
  bool noise_free = false;
  std::string label;
};

// How the bench offers pairs and takes symbols
struct Traffic {
  double valid_prob = 1.0;
  double ready_prob = 1.0;
  int burst_on = 0;
  int burst_off = 0;
  int gap = 0;
};

// Result of one section run
struct Outcome {
  bool done = false;
  bool ok = true;
  int latency = -1;
  uint64_t first_pair = 0;
  uint64_t last_pair = 0;
};

enum class Kill { kNone, kAbort, kReset };

// Variants of a run: a second start in mid-section, pair 0 offered before the start, start already given
struct Options {
  bool poke_start = false;
  bool hold_first = false;
  bool started = false;
};

struct Bench : pair_bench::Core<Val_rx_viterbi> {
  std::mt19937 rng{0x7e7b1701};
  int latency_max_seen = 0;
  bool in_reset = false;

  Bench(int argc, char** argv) : Core(argc, argv, kWatchdogCycles, 4 * kMaxReports) {}

  double uniform() { return std::uniform_real_distribution<>(0, 1)(rng); }

  // Random symbols, encoded, then soft values at the given noise
  Section make_section(int symbols, double amplitude, double sigma, double erase_prob, bool allow_minus8) {
    Section sec;
    std::uniform_int_distribution<int> sym_dist(0, 63);
    for (int i = 0; i < symbols; i++) sec.sent.push_back(static_cast<uint8_t>(sym_dist(rng)));
    std::vector<uint8_t> bits = viterbi_ref::section_bits(sec.sent);
    sec.bits = static_cast<int>(bits.size());
    std::normal_distribution<double> noise(0.0, 1.0);
    int low = allow_minus8 ? -8 : -7;
    for (const auto& c : viterbi_ref::encode(bits)) {
      int value[2];
      for (int k = 0; k < 2; k++) {
        double x = (c[k] ? amplitude : -amplitude) + sigma * noise(rng);
        int q = static_cast<int>(std::lround(x));
        q = std::clamp(q, low, 7);
        if (uniform() < erase_prob) q = 0;
        value[k] = q;
      }
      sec.pairs.push_back({value[0], value[1]});
    }
    sec.noise_free = (sigma == 0.0 && erase_prob == 0.0 && amplitude >= 0.5);
    sec.expect = viterbi_ref::pack_symbols(viterbi_ref::decode(sec.pairs));
    return sec;
  }

  // Error-free section with random magnitudes of the right sign
  Section make_clean_section(int symbols, bool saturate) {
    Section sec = make_section(symbols, 1.0, 0.0, 0.0, false);
    std::vector<uint8_t> bits = viterbi_ref::section_bits(sec.sent);
    std::vector<std::array<int, 2>> coded = viterbi_ref::encode(bits);
    std::uniform_int_distribution<int> mag(1, 7);
    for (size_t i = 0; i < coded.size(); i++) {
      int m0 = saturate ? 7 : mag(rng);
      int m1 = saturate ? 7 : mag(rng);
      int v0 = coded[i][0] ? m0 : -m0;
      int v1 = coded[i][1] ? m1 : -m1;
      if (saturate && !coded[i][0] && (rng() & 1)) v0 = -8;
      if (saturate && !coded[i][1] && (rng() & 1)) v1 = -8;
      sec.pairs[i] = {v0, v1};
    }
    sec.noise_free = true;
    sec.expect = viterbi_ref::pack_symbols(viterbi_ref::decode(sec.pairs));
    return sec;
  }

  void idle_inputs() {
    dut->i_start = 0;
    dut->i_bits = 0;
    dut->i_pair_valid = 0;
    dut->i_pair = rng() & 0x1FF;
    dut->i_sym_ready = 0;
    dut->i_abort = 0;
  }

  // Cycles in reset; outputs are checked in every cycle that follows a reset cycle
  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) {
      idle_inputs();
      dut->i_rst_n = 0;
      dut->i_sym_ready = rng() & 1;
      dut->i_pair_valid = rng() & 1;
      settle();
      if (in_reset) {
        if (dut->o_pair_ready) fail("o_pair_ready high in reset");
        if (dut->o_sym_valid) fail("o_sym_valid high in reset");
      }
      edge();
      in_reset = true;
    }
    dut->i_rst_n = 1;
  }

  // Start a section; the pulse is taken in a cycle with o_idle high
  void offer_first(const Section& sec) {
    dut->i_pair_valid = 1;
    dut->i_pair = pack_pair(sec.pairs[0], sec.pairs.size() == 1);
  }

  bool start(const Section& sec, const Traffic& traffic, bool hold_first) {
    for (int wait = 0; wait < kStallLimit; wait++) {
      idle_inputs();
      dut->i_rst_n = 1;
      dut->i_sym_ready = uniform() < traffic.ready_prob;
      if (hold_first) offer_first(sec);
      settle();
      if (hold_first && dut->o_pair_ready) fail("o_pair_ready high before the start");
      in_reset = false;
      if (dut->o_sym_valid) fail("o_sym_valid while idle");
      if (dut->o_idle) {
        dut->i_start = 1;
        dut->i_bits = static_cast<unsigned>(sec.bits);
        settle();
        edge();
        return true;
      }
      edge();
    }
    fail("o_idle never rose");
    return false;
  }

  // Report every differing bit of a symbol as section length, pair index, expected and seen bit
  void report_symbol(const Section& sec, size_t index, unsigned seen) {
    unsigned want = sec.expect[index];
    for (int b = 0; b < viterbi_ref::kSymBits; b++) {
      unsigned e = (want >> b) & 1u;
      unsigned s = (seen >> b) & 1u;
      if (e != s && reports < kMaxReports) {
        reports++;
        std::printf("  mismatch: section %d bits (%s), pair %zu, expected %u, seen %u\n", sec.bits, sec.label.c_str(),
                    index * viterbi_ref::kSymBits + b, e, s);
      }
    }
  }

  // Run one section to its end, or to an abort or reset in cycle kill_at after the start
  Outcome run(const Section& sec, const Traffic& traffic, Kill kill = Kill::kNone, uint64_t kill_at = 0,
              Options opt = Options{}) {
    Outcome out;
    if (!opt.started && !start(sec, traffic, opt.hold_first)) {
      out.ok = false;
      return out;
    }
    uint64_t started = cycle;
    size_t next_pair = 0;
    size_t next_sym = 0;
    bool presenting = opt.hold_first;
    bool idle_checked = false;
    int burst_left = traffic.burst_on;
    int off_left = 0;
    int gap_left = 0;
    int stall = 0;
    bool last_taken = false;
    bool latency_open = true;

    while (true) {
      idle_inputs();
      dut->i_rst_n = 1;

      // Offer pairs according to the traffic pattern
      if (!presenting && next_pair < sec.pairs.size()) {
        bool offer = false;
        if (traffic.gap > 0) {
          offer = (gap_left == 0);
        } else if (traffic.burst_on > 0) {
          if (off_left > 0) {
            off_left--;
          } else {
            offer = true;
          }
        } else {
          offer = uniform() < traffic.valid_prob;
        }
        if (offer) presenting = true;
      }
      if (gap_left > 0) gap_left--;
      if (presenting) {
        dut->i_pair_valid = 1;
        dut->i_pair = pack_pair(sec.pairs[next_pair], next_pair + 1 == sec.pairs.size());
      }
      dut->i_sym_ready = uniform() < traffic.ready_prob;

      // A second start in mid-section must be ignored
      if (opt.poke_start && cycle == started + 3 + sec.bits / 2) {
        dut->i_start = 1;
        dut->i_bits = 78;
      }

      bool killing = (kill != Kill::kNone) && (cycle - started >= kill_at);
      if (killing && kill == Kill::kAbort) dut->i_abort = 1;
      if (killing && kill == Kill::kReset) dut->i_rst_n = 0;
      settle();

      if (killing) {
        edge();
        out.done = false;
        return out;
      }

      if (!idle_checked) {
        idle_checked = true;
        if (dut->o_idle) fail("o_idle high in the cycle after the start");
      }

      bool pair_fire = dut->i_pair_valid && dut->o_pair_ready;
      bool sym_fire = dut->o_sym_valid && dut->i_sym_ready;

      // Latency from the last pair to the last symbol valid
      if (last_taken && latency_open && dut->o_sym_valid && ((dut->o_sym >> 6) & 1u) && next_sym + 1 == sec.expect.size()) {
        out.latency = static_cast<int>(cycle - out.last_pair);
        latency_open = false;
      }

      if (pair_fire) {
        if (next_pair == 0) out.first_pair = cycle;
        if (next_pair + 1 == sec.pairs.size()) {
          out.last_pair = cycle;
          last_taken = true;
        }
        next_pair++;
        presenting = false;
        gap_left = traffic.gap;
        if (traffic.burst_on > 0 && --burst_left <= 0) {
          burst_left = 1 + static_cast<int>(rng() % traffic.burst_on);
          off_left = static_cast<int>(rng() % (traffic.burst_off + 1));
        }
      }

      if (sym_fire) {
        unsigned data = dut->o_sym & 0x3Fu;
        bool last = (dut->o_sym >> 6) & 1u;
        if (next_sym >= sec.expect.size()) {
          fail("symbol beyond the end of section " + sec.label);
          out.ok = false;
        } else {
          bool want_last = (next_sym + 1 == sec.expect.size());
          if (data != sec.expect[next_sym]) {
            out.ok = false;
            report_symbol(sec, next_sym, data);
          }
          if (last != want_last) {
            out.ok = false;
            if (reports++ < kMaxReports) {
              std::printf("  last flag: section %d bits (%s), symbol %zu, expected %d, seen %d\n", sec.bits,
                          sec.label.c_str(), next_sym, want_last, last);
            }
          }
        }
        next_sym++;
      }

      stall = (pair_fire || sym_fire) ? 0 : stall + 1;
      edge();

      if (next_sym >= sec.expect.size()) break;
      if (stall > kStallLimit) {
        fail("no progress in section " + sec.label + " after pair " + std::to_string(next_pair) + " and symbol " +
             std::to_string(next_sym));
        out.ok = false;
        return out;
      }
    }

    // Idle again in the cycle after the last symbol
    idle_inputs();
    dut->i_rst_n = 1;
    settle();
    if (!dut->o_idle) {
      fail("o_idle low after the last symbol of " + sec.label);
      out.ok = false;
    }
    if (dut->o_sym_valid) {
      fail("symbol after the last one of " + sec.label);
      out.ok = false;
    }
    edge();
    out.done = true;
    return out;
  }

  // Run a section and count it, the sent bits checked too when it is noise-free
  Outcome run_checked(Section& sec, const Traffic& traffic, Options opt = Options{}) {
    if (sec.noise_free && sec.expect != sec.sent) {
      fail("bench reference does not decode the noise-free " + sec.label + " to the sent bits");
    }
    Outcome out = run(sec, traffic, Kill::kNone, 0, opt);
    check(out.done && out.ok, "section " + sec.label + " decoded wrong");
    if (out.done && traffic.ready_prob >= 1.0 && out.latency >= 0) {
      latency_max_seen = std::max(latency_max_seen, out.latency);
      check(out.latency <= kLatencyMax && out.latency <= kLatencyRequired,
            "latency " + std::to_string(out.latency) + " cycles in " + sec.label);
    }
    return out;
  }

  int random_symbols() {
    // Log-uniform lengths, weighted short
    double x = uniform() * std::log(static_cast<double>(kMaxSymbols));
    int s = static_cast<int>(std::exp(x));
    return std::clamp(s, 1, kMaxSymbols);
  }

  Traffic random_traffic(int index) {
    Traffic t;
    switch (index % 6) {
      case 0:
        break;
      case 1:
        t.valid_prob = 0.3 + 0.6 * uniform();
        t.ready_prob = 0.3 + 0.6 * uniform();
        break;
      case 2:
        t.ready_prob = 0.1 + 0.3 * uniform();
        break;
      case 3:
        t.valid_prob = 0.1 + 0.3 * uniform();
        break;
      case 4:
        t.burst_on = 1 + static_cast<int>(rng() % 64);
        t.burst_off = 1 + static_cast<int>(rng() % 200);
        t.ready_prob = 0.5 + 0.5 * uniform();
        break;
      default:
        t.valid_prob = 0.9;
        t.ready_prob = 0.05;
        break;
    }
    return t;
  }

};

}  // namespace

int main(int argc, char** argv) {
  Bench b(argc, argv);
  const double sigmas[] = {0.0, 0.5, 1.0, 1.5, 2.0, 2.5, 3.0, 4.0, 5.0, 7.0};

  // Reset from random state
  std::printf("viterbi: reset\n");
  b.reset(4);

  // Noise-free sections decode to the sent bits
  std::printf("viterbi: noise-free sections\n");
  for (int i = 0; i < 40; i++) {
    int symbols = (i < 10) ? 12 : (i < 20) ? 1 + i - 10 : b.random_symbols();
    Section sec = b.make_clean_section(symbols, i % 3 == 0);
    sec.label = "noise-free " + std::to_string(i);
    b.check(sec.expect == sec.sent, "reference differs from the sent bits in " + sec.label);
    b.run_checked(sec, b.random_traffic(i));
  }

  // PHR sections over a sweep of noise, erasures and saturation
  std::printf("viterbi: PHR sections at many noise levels\n");
  for (int i = 0; i < 800; i++) {
    double sigma = sigmas[i % 10];
    double amplitude = 2.0 + 5.0 * b.uniform();
    double erase = (i % 4 == 1) ? 0.05 + 0.3 * b.uniform() : 0.0;
    Section sec = b.make_section(12, amplitude, sigma, erase, (i % 2) == 0);
    sec.label = "PHR " + std::to_string(i) + " sigma " + std::to_string(sigma).substr(0, 4);
    b.run_checked(sec, b.random_traffic(i / 10));
  }

  // Payload sections of many lengths, the longest included
  std::printf("viterbi: payload sections\n");
  const int fixed_lengths[] = {1, 2, 3, 6, 7, 8, 9, 10, 13, 41, 100, 255, 511, 1000, 1563, 1564};
  for (int i = 0; i < 160; i++) {
    int symbols = (i < 16) ? fixed_lengths[i] : b.random_symbols();
    double sigma = sigmas[b.rng() % 10];
    double amplitude = 2.0 + 5.0 * b.uniform();
    double erase = (i % 5 == 2) ? 0.2 * b.uniform() : 0.0;
    Section sec = b.make_section(symbols, amplitude, sigma, erase, (i % 3) == 0);
    sec.label = "payload S " + std::to_string(symbols) + " sigma " + std::to_string(sigma).substr(0, 4);
    Traffic traffic = b.random_traffic(i);
    if (symbols > 600) traffic = Traffic{};
    b.run_checked(sec, traffic);
  }

  // Full rate: one pair per cycle with the output ready, and the latency bound
  std::printf("viterbi: full rate and latency\n");
  for (int i = 0; i < 24; i++) {
    int symbols = (i % 3 == 0) ? 12 : b.random_symbols() % 400 + 1;
    Section sec = b.make_section(symbols, 4.0, sigmas[i % 10], 0.0, true);
    sec.label = "full rate S " + std::to_string(symbols);
    auto out = b.run_checked(sec, Traffic{});
    if (out.done) {
      uint64_t span = out.last_pair - out.first_pair + 1;
      b.check(span == sec.pairs.size(), "full rate took " + std::to_string(span) + " cycles for " +
                                            std::to_string(sec.pairs.size()) + " pairs");
    }
  }
  std::printf("viterbi: longest latency seen %d cycles\n", b.latency_max_seen);

  // Sparse pairs, one every 100 cycles, and bursts
  std::printf("viterbi: sparse and burst traffic\n");
  for (int i = 0; i < 6; i++) {
    Section sec = b.make_section(i < 4 ? 12 : 41, 3.0, 2.0, 0.0, false);
    sec.label = "sparse " + std::to_string(i);
    Traffic t;
    t.gap = 99;
    t.ready_prob = (i & 1) ? 1.0 : 0.5;
    b.run_checked(sec, t);
  }
  for (int i = 0; i < 10; i++) {
    Section sec = b.make_section(b.random_symbols() % 300 + 1, 3.0, 2.5, 0.05, true);
    sec.label = "burst " + std::to_string(i);
    Traffic t;
    t.burst_on = 8 + static_cast<int>(b.rng() % 120);
    t.burst_off = 20 + static_cast<int>(b.rng() % 400);
    t.ready_prob = (i & 1) ? 1.0 : 0.6;
    b.run_checked(sec, t);
  }

  // A start in mid-section is ignored
  std::printf("viterbi: start while busy\n");
  for (int i = 0; i < 8; i++) {
    Section sec = b.make_section(i < 4 ? 12 : 60, 3.0, 1.5, 0.0, false);
    sec.label = "start while busy " + std::to_string(i);
    Options opt;
    opt.poke_start = true;
    b.run_checked(sec, b.random_traffic(i), opt);
  }

  // Abort in mid-section or while the last symbols drain, then a clean section
  std::printf("viterbi: abort\n");
  for (int i = 0; i < 40; i++) {
    Section sec = b.make_section((i % 2) ? 12 : 1 + static_cast<int>(b.rng() % 80), 3.0, 2.0, 0.0, false);
    sec.label = "aborted " + std::to_string(i);
    Traffic t = b.random_traffic(i);
    uint64_t at = (i % 4 == 3) ? sec.pairs.size() + b.rng() % 8 : b.rng() % (sec.pairs.size() + 20);
    b.run(sec, t, Kill::kAbort, at);
    b.idle_inputs();
    b.dut->i_rst_n = 1;
    b.dut->i_sym_ready = 1;
    b.settle();
    b.check(b.dut->o_idle && !b.dut->o_sym_valid && !b.dut->o_pair_ready, "decoder not idle after abort " +
                                                                          std::to_string(i));
    b.edge();
    for (int k = 0; k < 30; k++) {
      b.idle_inputs();
      b.dut->i_sym_ready = 1;
      b.settle();
      if (b.dut->o_sym_valid) {
        b.fail("symbol after abort " + std::to_string(i));
        break;
      }
      b.edge();
    }
    Section next = b.make_section(12, 4.0, 1.0, 0.0, false);
    next.label = "after abort " + std::to_string(i);
    b.run_checked(next, b.random_traffic(i + 1));
  }

  // Reset in mid-traffic, with a pair presented in the first cycle after it
  std::printf("viterbi: reset under traffic\n");
  for (int i = 0; i < 30; i++) {
    Section sec = b.make_section(1 + static_cast<int>(b.rng() % 60), 3.0, 2.0, 0.0, false);
    sec.label = "reset " + std::to_string(i);
    uint64_t at = b.rng() % (sec.pairs.size() + 20);
    b.run(sec, b.random_traffic(i), Kill::kReset, at);
    b.in_reset = true;
    b.reset(static_cast<int>(b.rng() % 3));

    // First cycle after reset: pair 0 offered, with the start or before it
    Section next = b.make_section(12, 4.0, 1.0, 0.0, false);
    next.label = "after reset " + std::to_string(i);
    bool with_start = (i % 2) == 0;
    b.idle_inputs();
    b.dut->i_rst_n = 1;
    b.offer_first(next);
    b.settle();
    b.in_reset = false;
    b.check(!b.dut->o_pair_ready && !b.dut->o_sym_valid, "pair taken before a start after reset " +
                                                             std::to_string(i));
    b.check(b.dut->o_idle, "not idle in the first cycle after reset " + std::to_string(i));
    Options opt;
    opt.hold_first = true;
    if (with_start) {
      b.dut->i_start = 1;
      b.dut->i_bits = static_cast<unsigned>(next.bits);
      b.settle();
      opt.started = true;
    }
    b.edge();
    b.run_checked(next, Traffic{}, opt);
  }

  std::printf("viterbi: done after %llu cycles, longest latency %d cycles\n", static_cast<unsigned long long>(b.cycle),
              b.latency_max_seen);
  al_coverage_dump(b.ctx.get(), "rx-viterbi");
  b.finish();
  return 0;
}
