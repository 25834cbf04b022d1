// RS encoder testbench

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Val_rs_enc.h"
#include "coding_ref.h"
#include "verilated.h"
#include "../common/pair_bench.h"
#include "../cov/coverage_dump.h"

using coding_ref::Sym;

namespace {

constexpr uint64_t kWatchdogCycles = 2000000;
constexpr int kIdleLimit = 200;

struct Bench : pair_bench::Core<Val_rs_enc> {
  std::mt19937 rng{0x5eed0001};

  // Stimulus and expected output
  std::deque<Sym> in_queue;
  std::deque<Sym> expect;
  std::vector<uint8_t> codeword;
  bool presenting = false;
  int idle = 0;
  int reset_cycles = 0;

  double valid_prob = 0.7;
  double ready_prob = 0.6;

  Bench(int argc, char** argv) : Core(argc, argv, kWatchdogCycles) {}

  static uint32_t pack(const Sym& s) {
    return (s.phr ? 0x100u : 0u) | (s.block_last ? 0x80u : 0u) | (s.section_last ? 0x40u : 0u) | s.data;
  }
  static Sym unpack(uint32_t v) {
    return {static_cast<uint8_t>(v & 0x3F), (v & 0x100) != 0, (v & 0x80) != 0, (v & 0x40) != 0};
  }

  // Queue random blocks and their expected codewords
  void add_blocks(int count, bool section_ends) {
    std::uniform_int_distribution<int> len_dist(1, 55);
    std::uniform_int_distribution<int> sym_dist(0, 63);
    std::vector<Sym> blocks;
    bool phr = (rng() & 1) != 0;
    for (int b = 0; b < count; b++) {
      int k = (b % 7 == 3) ? 1 : (b % 7 == 5) ? 55 : len_dist(rng);
      bool section_last = section_ends && (b == count - 1 || (rng() % 4) == 0);
      for (int i = 0; i < k; i++) {
        bool end = (i == k - 1);
        blocks.push_back({static_cast<uint8_t>(sym_dist(rng)), phr, end, end && section_last});
      }
    }
    for (const Sym& s : blocks) in_queue.push_back(s);
    for (const Sym& s : coding_ref::rs_stream(blocks)) expect.push_back(s);
  }

  // One clock: drive, sample the handshakes, then the rising edge
  void step(bool rst_n, bool abort) {
    dut->i_rst_n = rst_n;
    dut->i_abort = abort;
    if (!presenting && !in_queue.empty() && std::uniform_real_distribution<>(0, 1)(rng) < valid_prob) presenting = true;
    if (presenting && !in_queue.empty()) {
      dut->i_valid = 1;
      dut->i_sym = pack(in_queue.front());
    } else {
      dut->i_valid = 0;
      dut->i_sym = rng() & 0x1FF;
    }
    dut->i_ready = std::uniform_real_distribution<>(0, 1)(rng) < ready_prob;
    settle();

    bool in_fire = dut->i_valid && dut->o_ready && rst_n && !abort;
    bool out_fire = dut->o_valid && dut->i_ready && rst_n && !abort;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (reset_cycles > 1 && dut->o_valid) fail("o_valid high in reset");
    if (in_fire) {
      in_queue.pop_front();
      presenting = false;
    }
    if (out_fire) check_output(unpack(dut->o_sym));
    idle = (in_fire || out_fire) ? 0 : idle + 1;

    edge();
  }

  void check_output(const Sym& got) {
    if (expect.empty()) {
      fail("output beat with nothing expected");
      return;
    }
    Sym want = expect.front();
    expect.pop_front();
    codeword.push_back(got.data);
    if (!(got == want)) {
      char msg[160];
      std::snprintf(msg, sizeof msg, "beat %02x phr %d bl %d sl %d, expected %02x phr %d bl %d sl %d", got.data, got.phr,
                    got.block_last, got.section_last, want.data, want.phr, want.block_last, want.section_last);
      fail(msg);
    }
    if (got.block_last) {
      if (coding_ref::syndromes_zero(codeword) && codeword.size() >= 9 && codeword.size() <= 63) passed++;
      else fail("codeword with nonzero syndrome or bad length");
      codeword.clear();
    }
  }

  // Run until every expected beat is out
  void drain() {
    while (!expect.empty()) {
      step(true, false);
      if (idle > kIdleLimit) {
        fail("stream stalled");
        break;
      }
    }
  }

  // Drop everything in flight after an abort or reset
  void flush_expectations() {
    in_queue.clear();
    expect.clear();
    codeword.clear();
    presenting = false;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench b(argc, argv);

  // Reset from random state
  std::printf("rs: reset\n");
  for (int i = 0; i < 4; i++) b.step(false, false);

  // Random blocks with random backpressure
  std::printf("rs: random blocks\n");
  for (int round = 0; round < 40; round++) {
    b.valid_prob = 0.3 + 0.1 * (round % 7);
    b.ready_prob = 0.2 + 0.1 * (round % 8);
    b.add_blocks(12, true);
    b.drain();
  }

  // Full rate: every cycle carries a beat
  std::printf("rs: full rate\n");
  b.valid_prob = 1.0;
  b.ready_prob = 1.0;
  b.add_blocks(20, true);
  size_t beats = b.expect.size();
  uint64_t start = b.cycle;
  b.drain();
  uint64_t spent = b.cycle - start;
  if (spent > beats + 2) {
    char msg[96];
    std::snprintf(msg, sizeof msg, "full rate took %llu cycles for %zu beats", static_cast<unsigned long long>(spent),
                  beats);
    b.fail(msg);
  } else {
    b.passed++;
  }

  // Abort in mid-block, then a clean block
  std::printf("rs: abort\n");
  for (int round = 0; round < 30; round++) {
    b.valid_prob = 0.8;
    b.ready_prob = 0.7;
    b.add_blocks(3, true);
    int wait = static_cast<int>(b.rng() % 120);
    for (int i = 0; i < wait && !b.expect.empty(); i++) b.step(true, false);
    b.step(true, true);
    b.flush_expectations();
    b.settle();
    if (b.dut->o_valid) b.fail("o_valid after abort");
    b.add_blocks(2, true);
    b.drain();
  }

  // Reset in mid-traffic, with a beat in the first cycle after it
  std::printf("rs: reset under traffic\n");
  for (int round = 0; round < 30; round++) {
    b.valid_prob = 0.8;
    b.ready_prob = 0.7;
    b.add_blocks(3, true);
    int wait = static_cast<int>(b.rng() % 120);
    for (int i = 0; i < wait && !b.expect.empty(); i++) b.step(true, false);
    int hold = 1 + static_cast<int>(b.rng() % 3);
    b.flush_expectations();
    for (int i = 0; i < hold; i++) b.step(false, false);
    b.add_blocks(2, true);
    b.valid_prob = 1.0;
    b.presenting = true;
    b.dut->i_rst_n = 1;
    b.settle();
    if (!b.dut->o_ready) b.fail("not ready in the first cycle after reset");
    b.drain();
  }

  std::printf("rs: done after %llu cycles\n", static_cast<unsigned long long>(b.cycle));
  al_coverage_dump(b.ctx.get(), "rs");
  b.finish();
  return 0;
}
