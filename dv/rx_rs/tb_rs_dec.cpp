// RS decoder testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "../common/pair_bench.h"
#include "../cov/coverage_dump.h"
#include "Val_rx_rs_dec.h"
#include "rs_ref.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWatchdogCycles = 4000000;
constexpr int kStallLimit = 3000;
constexpr int kLatencyLimit = 200;
constexpr int kIsolatedOverhead = 25;
constexpr unsigned kSymLast = 0x40;
constexpr unsigned kStatusFail = 0x8;

// Command timing against the block's first symbol
enum CmdMode { kCmdEarly, kCmdWithFirst, kCmdLate };

struct Block {
  int k = 0;
  std::vector<uint8_t> word;  // received symbols in sending order
  rs_ref::Result want;
  std::string tag;
  std::vector<uint8_t> seen;
  std::vector<unsigned> seen_status;
  bool all_in = false;
  uint64_t last_in_cycle = 0;
};

struct Bench : pair_bench::Core<Val_rx_rs_dec> {
  std::mt19937 rng{0x52530002};

  // Blocks from the oldest still expected at the output, by absolute number
  std::deque<Block> blocks;
  size_t base = 0;
  size_t added = 0;
  size_t cmd_sent = 0;
  size_t sym_block = 0;
  size_t sym_index = 0;
  bool cmd_presenting = false;
  bool sym_presenting = false;
  int sym_wait = 0;
  int idle = 0;
  int reset_cycle = 0;

  // Stimulus settings of the running phase
  double cmd_prob = 0.5;
  double valid_prob = 0.7;
  double ready_prob = 0.7;
  CmdMode cmd_mode = kCmdEarly;
  bool check_latency = false;
  bool check_isolated = false;
  int worst_stream_latency = 0;
  int worst_isolated_excess = -1000;

  // Output stability across a stall
  bool out_stalled = false;
  unsigned stalled_sym = 0;
  unsigned stalled_status = 0;

  Bench(int argc, char** argv) : Core(argc, argv, kWatchdogCycles) {}

  bool chance(double p) { return std::uniform_real_distribution<>(0, 1)(rng) < p; }
  Block& block(size_t number) { return blocks[number - base]; }

  // Queue a block with errors at the given positions of the sent word
  void add_word(int k, std::vector<uint8_t> word, const std::string& tag) {
    Block b;
    b.k = k;
    b.word = std::move(word);
    b.want = rs_ref::decode(b.word, k);
    b.tag = tag;
    blocks.push_back(std::move(b));
    added++;
  }

  std::vector<uint8_t> random_data(int k) {
    std::vector<uint8_t> data(k);
    for (auto& d : data) d = rng() & 63;
    return data;
  }

  std::vector<int> random_positions(int n, int count) {
    std::vector<int> order(n);
    std::iota(order.begin(), order.end(), 0);
    std::shuffle(order.begin(), order.end(), rng);
    order.resize(count);
    return order;
  }

  // Random block with errors at distinct positions, nonzero values
  void add_block(int k, int errors, const std::vector<int>& where = {}) {
    std::vector<uint8_t> data = random_data(k);
    std::vector<uint8_t> word = rs_ref::encode(data);
    int n = k + rs_ref::kParity;
    std::vector<int> positions = where.empty() ? random_positions(n, std::min(errors, n)) : where;
    for (int index : positions) word[index] ^= static_cast<uint8_t>(1 + rng() % 63);
    int count = static_cast<int>(positions.size());
    add_word(k, word, "k=" + std::to_string(k) + " errors=" + std::to_string(count));

    // Up to four errors the reference must return the sent block
    if (count <= rs_ref::kCorrectable) {
      const rs_ref::Result& r = blocks.back().want;
      check(!r.fail && r.data == data && r.corrections == count,
            "reference does not correct " + blocks.back().tag);
    }
  }

  // Word at distance d = 5..8 from the sent codeword and 9 - d from another one
  void add_miscorrection(int k, int distance) {
    std::vector<uint8_t> data = random_data(k);
    std::vector<uint8_t> sent = rs_ref::encode(data);
    std::vector<uint8_t> unit(k, 0);
    int data_index = static_cast<int>(rng() % k);
    unit[data_index] = static_cast<uint8_t>(1 + rng() % 63);
    std::vector<uint8_t> weight9 = rs_ref::encode(unit);

    // Support of a weight-9 codeword: the data symbol and every parity symbol
    std::vector<int> support{data_index};
    for (int i = 0; i < rs_ref::kParity; i++) support.push_back(k + i);
    std::shuffle(support.begin(), support.end(), rng);
    std::vector<uint8_t> word = sent;
    for (int i = 0; i < distance; i++) word[support[i]] ^= weight9[support[i]];
    add_word(k, word, "k=" + std::to_string(k) + " miscorrection distance=" + std::to_string(distance));

    std::vector<uint8_t> other = sent;
    for (size_t i = 0; i < other.size(); i++) other[i] ^= weight9[i];
    const rs_ref::Result& r = blocks.back().want;
    check(!r.fail && r.corrections == 9 - distance &&
              std::equal(r.data.begin(), r.data.end(), other.begin()),
          "reference misses the near codeword of " + blocks.back().tag);
  }

  bool cmd_allowed() const {
    if (cmd_sent >= added) return false;
    switch (cmd_mode) {
      case kCmdEarly:
        return true;
      case kCmdWithFirst:
        return sym_block >= cmd_sent;
      case kCmdLate:
        return sym_block > cmd_sent || (sym_block == cmd_sent && sym_presenting && sym_wait >= 3);
    }
    return true;
  }

  // One clock: drive, check and sample the handshakes, then the rising edge
  void step(bool rst_n, bool abort, bool first_after_reset = false) {
    dut->i_rst_n = rst_n;
    dut->i_abort = abort;
    if (!cmd_presenting && cmd_allowed() && chance(cmd_prob)) cmd_presenting = true;
    if (!sym_presenting && sym_block < added && chance(valid_prob)) {
      sym_presenting = true;
      sym_wait = 0;
    }
    dut->i_cmd_valid = cmd_presenting;
    dut->i_cmd_k = cmd_presenting ? block(cmd_sent).k : (rng() & 63);
    dut->i_sym_valid = sym_presenting;
    if (sym_presenting) {
      const Block& b = block(sym_block);
      bool last = (sym_index + 1 == b.word.size());
      dut->i_sym = (last ? kSymLast : 0u) | b.word[sym_index];
    } else {
      dut->i_sym = rng() & 0x7F;
    }
    dut->i_sym_ready = chance(ready_prob);
    settle();

    // Ports closed in reset and in the first cycle after it
    reset_cycle = rst_n ? 0 : reset_cycle + 1;
    std::string when = rst_n ? "in the first cycle after reset" : "in reset cycle " + std::to_string(reset_cycle);
    if (!rst_n && dut->o_sym_valid) fail("o_sym_valid high " + when);
    if ((!rst_n || first_after_reset) && dut->o_cmd_ready) fail("o_cmd_ready high " + when);
    if ((!rst_n || first_after_reset) && dut->o_sym_ready) fail("o_sym_ready high " + when);

    // A stalled beat stays, payload unchanged
    if (out_stalled && rst_n) {
      if (!dut->o_sym_valid || dut->o_sym != stalled_sym || dut->o_status != stalled_status) {
        fail("output beat changed or dropped while stalled");
      }
    }
    out_stalled = rst_n && !abort && dut->o_sym_valid && !dut->i_sym_ready;
    stalled_sym = dut->o_sym;
    stalled_status = dut->o_status;

    bool live = rst_n && !abort;
    bool cmd_fire = live && dut->i_cmd_valid && dut->o_cmd_ready;
    bool sym_fire = live && dut->i_sym_valid && dut->o_sym_ready;
    bool out_fire = live && dut->o_sym_valid && dut->i_sym_ready;
    if (cmd_fire) {
      cmd_sent++;
      cmd_presenting = false;
    }
    if (sym_fire) {
      if (sym_block >= cmd_sent) fail("symbol taken before its block's command");
      Block& b = block(sym_block);
      sym_presenting = false;
      if (++sym_index == b.word.size()) {
        b.all_in = true;
        b.last_in_cycle = cycle;
        sym_block++;
        sym_index = 0;
      }
    } else if (sym_presenting) {
      sym_wait++;
    }
    if (out_fire) check_output(dut->o_sym, dut->o_status);
    idle = (cmd_fire || sym_fire || out_fire) ? 0 : idle + 1;

    edge();
  }

  void check_output(unsigned sym, unsigned status) {
    if (base >= added) {
      fail("output beat with no block expected");
      return;
    }
    Block& b = block(base);
    if (!b.all_in) fail("output beat before its block was complete, " + b.tag);
    b.seen.push_back(sym & 63);
    b.seen_status.push_back(status);
    bool last = (sym & kSymLast) != 0;
    bool want_last = static_cast<int>(b.seen.size()) == b.k;
    if (last != want_last) {
      fail("last flag on beat " + std::to_string(b.seen.size() - 1) + " of " + b.tag);
    }
    if (!last && !want_last) return;
    finish_block(b);
    blocks.pop_front();
    base++;
  }

  void finish_block(Block& b) {
    unsigned want_status = (b.want.fail ? kStatusFail : 0u) | static_cast<unsigned>(b.want.corrections);
    bool ok = (b.seen == b.want.data);
    for (unsigned status : b.seen_status) ok = ok && status == want_status;
    if (ok) {
      passed++;
    } else {
      failed++;
      std::printf("FAIL cycle %llu: %s\n  in  ", static_cast<unsigned long long>(cycle), b.tag.c_str());
      for (uint8_t s : b.word) std::printf(" %d", s);
      std::printf("\n  want fail %d corrections %d data", b.want.fail, b.want.corrections);
      for (uint8_t s : b.want.data) std::printf(" %d", s);
      std::printf("\n  seen status");
      for (unsigned s : b.seen_status) std::printf(" %x", s);
      std::printf(" data");
      for (uint8_t s : b.seen) std::printf(" %d", s);
      std::printf("\n");
    }

    // Last input symbol to last output beat
    int latency = static_cast<int>(cycle - b.last_in_cycle);
    if (check_latency) {
      worst_stream_latency = std::max(worst_stream_latency, latency);
      check(latency <= kLatencyLimit, b.tag + " took " + std::to_string(latency) + " cycles to its last beat");
    }
    if (check_isolated) {
      int bound = 2 * b.k + rs_ref::kParity + kIsolatedOverhead;
      worst_isolated_excess = std::max(worst_isolated_excess, latency - (2 * b.k + rs_ref::kParity));
      check(latency <= bound,
            b.tag + " isolated took " + std::to_string(latency) + " cycles, bound " + std::to_string(bound));
    }
  }

  // Run until every queued block is out
  void drain() {
    while (base < added) {
      step(true, false);
      if (idle > kStallLimit) {
        fail("stream stalled with " + std::to_string(added - base) + " blocks expected");
        forget();
        return;
      }
    }
  }

  // Drop all stimulus and expectations after an abort or reset
  void forget() {
    blocks.clear();
    base = added = cmd_sent = sym_block = sym_index = 0;
    cmd_presenting = sym_presenting = false;
    out_stalled = false;
  }

  void settings(double cmd, double valid, double ready, CmdMode mode) {
    cmd_prob = cmd;
    valid_prob = valid;
    ready_prob = ready;
    cmd_mode = mode;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench b(argc, argv);

  // Reset from random state
  std::printf("rx_rs: reset\n");
  for (int i = 0; i < 4; i++) b.step(false, false);
  b.step(true, false, true);

  // Every k with 0 to 8 errors, varied handshakes
  std::printf("rx_rs: every k, 0 to 8 errors\n");
  for (int k = 1; k <= rs_ref::kMaxData; k++) {
    CmdMode mode = static_cast<CmdMode>(k % 3);
    b.settings(0.3 + 0.1 * (k % 7), 0.4 + 0.1 * (k % 7), 0.3 + 0.1 * (k % 8), mode);
    for (int repeat = 0; repeat < 4; repeat++) {
      for (int errors = 0; errors <= 8; errors++) b.add_block(k, errors);
    }
    b.drain();
  }

  // Errors at the edges of the block
  std::printf("rx_rs: error positions at the block edges\n");
  b.settings(0.8, 0.9, 0.9, kCmdEarly);
  for (int k : {1, 2, 4, 17, 54, 55}) {
    int n = k + rs_ref::kParity;
    b.add_block(k, 1, {0});
    b.add_block(k, 1, {n - 1});
    b.add_block(k, 2, {0, n - 1});
    b.add_block(k, 4, {n - 4, n - 3, n - 2, n - 1});
    b.add_block(k, 4, {k, k + 1, k + 2, k + 3});
    if (k >= 4) b.add_block(k, 4, {0, 1, 2, 3});
    b.add_block(k, 8, {0, 1, 2, n - 5, n - 4, n - 3, n - 2, n - 1});
  }
  b.drain();

  // Words within distance 4 of another codeword
  std::printf("rx_rs: near another codeword\n");
  b.settings(0.6, 0.7, 0.6, kCmdWithFirst);
  for (int k = 1; k <= rs_ref::kMaxData; k += 3) {
    for (int distance = 5; distance <= 8; distance++) b.add_miscorrection(k, distance);
  }
  b.drain();

  // Full rate in, output never stalled
  std::printf("rx_rs: streaming, latency bound\n");
  b.settings(1.0, 1.0, 1.0, kCmdEarly);
  b.check_latency = true;
  for (int i = 0; i < 200; i++) b.add_block(1 + static_cast<int>(b.rng() % 55), static_cast<int>(b.rng() % 9));
  b.drain();
  for (int i = 0; i < 60; i++) b.add_block(i % 2 ? 55 : 1 + static_cast<int>(b.rng() % 4), i % 5);
  b.drain();
  b.check_latency = false;
  std::printf("rx_rs: worst streaming latency %d cycles\n", b.worst_stream_latency);

  // One block at a time
  std::printf("rx_rs: isolated blocks\n");
  b.check_isolated = true;
  for (int k : {1, 4, 13, 30, 54, 55}) {
    for (int errors : {0, 4, 7}) {
      b.add_block(k, errors);
      b.drain();
      for (int i = 0; i < 50; i++) b.step(true, false);
    }
  }
  b.check_isolated = false;
  std::printf("rx_rs: worst isolated latency n + k + %d\n", b.worst_isolated_excess);

  // Abort at a random point, then clean blocks
  std::printf("rx_rs: abort\n");
  for (int round = 0; round < 40; round++) {
    b.settings(0.7, 0.8, 0.2 + 0.02 * round, static_cast<CmdMode>(round % 3));
    for (int i = 0; i < 3; i++) b.add_block(1 + static_cast<int>(b.rng() % 55), static_cast<int>(b.rng() % 6));
    int cycles = static_cast<int>(b.rng() % 250);
    for (int i = 0; i < cycles && b.base < b.added; i++) b.step(true, false);
    b.step(true, true);
    b.forget();
    b.dut->i_abort = 0;
    b.dut->i_cmd_valid = 0;
    b.dut->i_sym_valid = 0;
    b.settle();
    b.check(!b.dut->o_sym_valid, "output still valid in the cycle after abort");
    for (int i = 0; i < 2; i++) b.add_block(1 + static_cast<int>(b.rng() % 55), static_cast<int>(b.rng() % 5));
    b.drain();
  }

  // Reset in mid-traffic, a command and symbol waiting in the first cycle after it
  std::printf("rx_rs: reset under traffic\n");
  for (int round = 0; round < 20; round++) {
    b.settings(0.7, 0.8, 0.5, static_cast<CmdMode>(round % 3));
    for (int i = 0; i < 3; i++) b.add_block(1 + static_cast<int>(b.rng() % 55), static_cast<int>(b.rng() % 6));
    int cycles = static_cast<int>(b.rng() % 250);
    for (int i = 0; i < cycles && b.base < b.added; i++) b.step(true, false);
    int reset_cycles = 1 + round % 3;
    for (int i = 0; i < reset_cycles; i++) b.step(false, false);
    b.forget();
    b.settings(1.0, 1.0, 0.7, kCmdEarly);
    b.add_block(1 + static_cast<int>(b.rng() % 55), static_cast<int>(b.rng() % 5));
    b.add_block(1 + static_cast<int>(b.rng() % 55), static_cast<int>(b.rng() % 5));
    b.step(true, false, true);
    b.drain();
  }

  al_coverage_dump(b.ctx.get(), "rx_rs");
  b.finish();
}
