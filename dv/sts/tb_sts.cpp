// AES and STS generator testbench

#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_sts_tb.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

using Block = std::array<uint8_t, 16>;
using Iv = std::array<uint8_t, 12>;

constexpr int kAesLatency = 11;
constexpr int kGapWords = 128;
constexpr int kPositions = 4096;
constexpr int kSegmentWords = 2 * kPositions;
constexpr int kBlocksPerSegment = kPositions / 128;
constexpr int kFirstWordBound = 16;
constexpr uint8_t kWordPos = 0x01;
constexpr uint8_t kWordNeg = 0x03;

// Software AES-128, S-box built from the field inverse and the affine map
class Aes128 {
 public:
  Aes128() {
    for (int x = 0; x < 256; x++) {
      uint8_t b = inverse(static_cast<uint8_t>(x));
      sbox_[x] = static_cast<uint8_t>(b ^ rotl(b, 1) ^ rotl(b, 2) ^ rotl(b, 3) ^ rotl(b, 4) ^ 0x63);
    }
  }

  uint8_t sbox(uint8_t x) const { return sbox_[x]; }

  Block encrypt(const Block& key, const Block& in) const {
    // Expand all eleven round keys
    std::array<uint8_t, 176> w{};
    for (int i = 0; i < 16; i++) w[i] = key[i];
    uint8_t rcon = 1;
    for (int i = 4; i < 44; i++) {
      uint8_t t[4] = {w[4 * i - 4], w[4 * i - 3], w[4 * i - 2], w[4 * i - 1]};
      if (i % 4 == 0) {
        uint8_t first = t[0];
        t[0] = static_cast<uint8_t>(sbox_[t[1]] ^ rcon);
        t[1] = sbox_[t[2]];
        t[2] = sbox_[t[3]];
        t[3] = sbox_[first];
        rcon = mul(rcon, 2);
      }
      for (int k = 0; k < 4; k++) w[4 * i + k] = static_cast<uint8_t>(w[4 * i - 16 + k] ^ t[k]);
    }

    Block s = in;
    add_round_key(s, w, 0);
    for (int round = 1; round <= 10; round++) {
      for (auto& b : s) b = sbox_[b];
      Block shifted;
      for (int c = 0; c < 4; c++) {
        for (int r = 0; r < 4; r++) shifted[4 * c + r] = s[4 * ((c + r) % 4) + r];
      }
      s = shifted;
      if (round < 10) {
        for (int c = 0; c < 4; c++) {
          uint8_t a0 = s[4 * c], a1 = s[4 * c + 1], a2 = s[4 * c + 2], a3 = s[4 * c + 3];
          s[4 * c] = static_cast<uint8_t>(mul(a0, 2) ^ mul(a1, 3) ^ a2 ^ a3);
          s[4 * c + 1] = static_cast<uint8_t>(a0 ^ mul(a1, 2) ^ mul(a2, 3) ^ a3);
          s[4 * c + 2] = static_cast<uint8_t>(a0 ^ a1 ^ mul(a2, 2) ^ mul(a3, 3));
          s[4 * c + 3] = static_cast<uint8_t>(mul(a0, 3) ^ a1 ^ a2 ^ mul(a3, 2));
        }
      }
      add_round_key(s, w, round);
    }
    return s;
  }

 private:
  static uint8_t rotl(uint8_t v, int n) { return static_cast<uint8_t>((v << n) | (v >> (8 - n))); }

  // Shift-and-add multiply modulo x^8+x^4+x^3+x+1
  static uint8_t mul(uint8_t a, uint8_t b) {
    uint8_t p = 0;
    while (b) {
      if (b & 1) p ^= a;
      a = static_cast<uint8_t>((a << 1) ^ ((a & 0x80) ? 0x1B : 0));
      b >>= 1;
    }
    return p;
  }

  // a^254, which maps 0 to 0
  static uint8_t inverse(uint8_t a) {
    uint8_t result = 1;
    for (int i = 0; i < 254; i++) result = mul(result, a);
    return a ? result : 0;
  }

  static void add_round_key(Block& s, const std::array<uint8_t, 176>& w, int round) {
    for (int i = 0; i < 16; i++) s[i] ^= w[16 * round + i];
  }

  std::array<uint8_t, 256> sbox_{};
};

Block from_hex(const char* hex) {
  Block b{};
  for (int i = 0; i < 16; i++) b[i] = static_cast<uint8_t>(std::stoi(std::string(hex + 2 * i, 2), nullptr, 16));
  return b;
}

std::string to_hex(const uint8_t* bytes, int count) {
  std::string s;
  char part[3];
  for (int i = 0; i < count; i++) {
    snprintf(part, sizeof part, "%02x", bytes[i]);
    s += part;
  }
  return s;
}

// Counter-mode keystream, block j encrypting IV || j with j big-endian
std::vector<uint8_t> keystream(const Aes128& aes, const Block& key, const Iv& iv, uint32_t first, int blocks) {
  std::vector<uint8_t> out;
  for (int j = 0; j < blocks; j++) {
    Block counter{};
    for (int i = 0; i < 12; i++) counter[i] = iv[i];
    uint32_t count = first + static_cast<uint32_t>(j);
    for (int i = 0; i < 4; i++) counter[12 + i] = static_cast<uint8_t>(count >> (24 - 8 * i));
    Block ks = aes.encrypt(key, counter);
    out.insert(out.end(), ks.begin(), ks.end());
  }
  return out;
}

// Chip words of a whole STS, read byte 0 first and MSB first
std::vector<uint8_t> sts_words(const Aes128& aes, const Block& key, const Iv& iv, int segments) {
  std::vector<uint8_t> ks = keystream(aes, key, iv, 0, segments * kBlocksPerSegment);
  std::vector<uint8_t> words(kGapWords, 0);
  for (int s = 0; s < segments; s++) {
    for (int p = 0; p < kPositions; p++) {
      int m = s * kPositions + p;
      bool one = (ks[m / 8] >> (7 - m % 8)) & 1;
      words.push_back(one ? kWordPos : kWordNeg);
      words.push_back(0);
    }
    words.insert(words.end(), kGapWords, 0);
  }
  return words;
}

int segments_of(int code) { return code == 0 ? 1 : code == 1 ? 2 : 4; }

struct Tally {
  int passed = 0;
  int failed = 0;
  void record(const std::string& name, bool ok) {
    printf("%s: %s\n", ok ? "PASS" : "FAIL", name.c_str());
    fflush(stdout);
    ok ? passed++ : failed++;
  }
};

// Ready patterns
enum class Ready { kAlways, kRandom, kStalls };

// After the last word: idle cycles checked, or the next start in the same or the next cycle
enum class End { kIdle, kSameCycle, kNextCycle };

struct StsRun {
  int code = 0;
  Block key{};
  Iv iv{};
  Ready ready = Ready::kAlways;
  int ready_percent = 100;
  int64_t abort_at = -1;  // words taken before the abort
  int64_t reset_at = -1;  // words taken before the reset
  int abort_idle = 3 * kAesLatency;
  End end = End::kIdle;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Val_sts_tb>(context_);
    dut_->i_aes_rst_n = 0;
    dut_->i_sts_rst_n = 0;
    dut_->i_sts_segments = 0;
  }

  ~Bench() { dut_->final(); }

  int first_latency() const { return first_latency_; }

  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  Block random_block() {
    Block b;
    for (auto& x : b) x = static_cast<uint8_t>(rng_());
    return b;
  }

  Iv random_iv() {
    Iv v;
    for (auto& x : v) x = static_cast<uint8_t>(rng_());
    return v;
  }

  void reset_both(int cycles) {
    dut_->i_aes_rst_n = 0;
    dut_->i_sts_rst_n = 0;
    idle_inputs();
    for (int i = 0; i < cycles; i++) cycle();
    dut_->i_aes_rst_n = 1;
    dut_->i_sts_rst_n = 1;
  }

  // AES

  // Start a block in the open cycle and run to its done cycle, which is left open
  bool aes_block(const Block& key, const Block& in, const Block& expect) {
    errors_ = 0;
    set_wide(dut_->i_aes_key, key);
    set_wide(dut_->i_aes_block, in);
    dut_->i_aes_start = 1;
    dut_->i_aes_abort = 0;
    low();
    if (dut_->o_aes_busy) fail("busy in the start cycle");
    high();
    dut_->i_aes_start = 0;

    // Inputs are taken at start, so scramble them while the rounds run
    set_wide(dut_->i_aes_key, random_block());
    set_wide(dut_->i_aes_block, random_block());
    for (int c = 1; c <= kAesLatency; c++) {
      low();
      bool done = dut_->o_aes_done;
      bool busy = dut_->o_aes_busy;
      if (c < kAesLatency) {
        if (!busy || done) fail("cycle " + std::to_string(c) + ": busy " + std::to_string(busy) + " done " +
                                std::to_string(done));
        high();
      } else {
        if (busy || !done) fail("no done after " + std::to_string(kAesLatency) + " cycles");
        Block got = get_wide(dut_->o_aes_block);
        if (got != expect) fail("block " + to_hex(got.data(), 16) + ", expected " + to_hex(expect.data(), 16));
      }
    }
    aes_result_ = expect;
    return errors_ == 0;
  }

  // Close the open cycle and wait, checking that the result holds and done stays low
  void aes_idle(int cycles) {
    dut_->i_aes_start = 0;
    dut_->i_aes_abort = 0;
    high();
    for (int i = 0; i < cycles; i++) {
      low();
      if (dut_->o_aes_done || dut_->o_aes_busy) fail("done or busy while idle");
      if (get_wide(dut_->o_aes_block) != aes_result_) fail("result changed before the next start");
      high();
    }
  }

  // Start, abort after some cycles, and check that the block is dropped
  bool aes_abort(int abort_cycle, int idle_after) {
    errors_ = 0;
    set_wide(dut_->i_aes_key, random_block());
    set_wide(dut_->i_aes_block, random_block());
    dut_->i_aes_start = 1;
    dut_->i_aes_abort = abort_cycle == 0;
    low();
    high();
    dut_->i_aes_start = 0;
    for (int c = 1; c <= abort_cycle; c++) {
      dut_->i_aes_abort = c == abort_cycle;
      low();
      if (c <= kAesLatency - 1 && !dut_->o_aes_busy) fail("not busy before the abort");
      if (c == kAesLatency && !dut_->o_aes_done) fail("no done in the abort cycle");
      high();
    }
    dut_->i_aes_abort = 0;
    for (int i = 0; i < idle_after; i++) {
      low();
      if (dut_->o_aes_busy || dut_->o_aes_done) fail("busy or done after the abort");
      high();
    }
    return errors_ == 0;
  }

  // Reset in mid-block; the first cycle after it is left open
  bool aes_reset(int reset_cycle) {
    errors_ = 0;
    set_wide(dut_->i_aes_key, random_block());
    set_wide(dut_->i_aes_block, random_block());
    dut_->i_aes_start = 1;
    low();
    high();
    dut_->i_aes_start = 0;
    for (int c = 1; c < reset_cycle; c++) cycle();
    dut_->i_aes_rst_n = 0;
    low();
    high();
    low();
    if (dut_->o_aes_busy || dut_->o_aes_done) fail("busy or done in reset");
    high();
    dut_->i_aes_rst_n = 1;
    low();
    if (dut_->o_aes_busy || dut_->o_aes_done) fail("busy or done after reset");
    return errors_ == 0;
  }

  // STS

  // Start an STS in the open or next cycle and take its words
  bool sts_run(const Aes128& aes, const StsRun& r, bool cycle_open) {
    errors_ = 0;
    std::vector<uint8_t> expect = sts_words(aes, r.key, r.iv, segments_of(r.code));
    const int64_t words = static_cast<int64_t>(expect.size());

    // Start cycle
    set_wide(dut_->i_sts_key, r.key);
    set_iv(r.iv);
    dut_->i_sts_segments = static_cast<uint8_t>(r.code);
    dut_->i_sts_start = 1;
    dut_->i_sts_abort = 0;
    dut_->i_sts_ready = static_cast<uint8_t>(rng_() & 1);
    low();
    if (!cycle_open && dut_->o_sts_valid) fail("word offered before the start");
    high();
    dut_->i_sts_start = 0;

    int64_t taken = 0;
    int64_t cycles = 0;
    int64_t ready_cycles = 0;
    int64_t first_valid = -1;
    int stall_left = 0;
    bool held = false;
    uint8_t held_chips = 0;
    bool held_last = false;
    const int64_t watchdog = 12 * words + 200000;

    while (true) {
      cycles++;
      if (cycles > watchdog || ready_cycles > words + 2 * kFirstWordBound) {
        fail("watchdog expired after " + std::to_string(taken) + " of " + std::to_string(words) + " words");
        finish_run();
        return false;
      }
      bool ready = next_ready(r, stall_left);
      bool abort = r.abort_at >= 0 && taken == r.abort_at;
      bool reset = r.reset_at >= 0 && taken == r.reset_at;
      dut_->i_sts_ready = ready;
      dut_->i_sts_abort = abort;
      dut_->i_sts_rst_n = !reset;
      low();
      ready_cycles += ready;

      // Check the offered word against the stream and the hold rule
      bool valid = dut_->o_sts_valid;
      uint8_t chips = dut_->o_sts_chips;
      bool last = dut_->o_sts_last;
      if (held && (!valid || chips != held_chips || last != held_last)) fail("word changed before it was taken");
      if (valid && first_valid < 0) {
        first_valid = cycles;
        first_latency_ = static_cast<int>(cycles);
        if (cycles > kFirstWordBound) fail("first word after " + std::to_string(cycles) + " cycles");
      }
      if (first_valid >= 0 && !valid && !abort && !reset) fail("bubble at word " + std::to_string(taken));
      if (!valid && last) fail("o_last without o_valid");
      bool transfer = valid && ready && !abort && !reset;
      if (transfer) {
        if (chips != expect[taken]) {
          fail("word " + std::to_string(taken) + " is " + std::to_string(chips) + ", expected " +
               std::to_string(expect[taken]));
        }
        if (last != (taken + 1 == words)) fail("o_last wrong at word " + std::to_string(taken));
        taken++;
      }
      held = valid && !ready && !abort;
      held_chips = chips;
      held_last = last;

      if (reset) {
        high();
        low();
        if (dut_->o_sts_valid) fail("o_valid in reset");
        high();
        dut_->i_sts_rst_n = 1;
        finish_run();
        return errors_ == 0;
      }
      if (abort) {
        high();
        dut_->i_sts_abort = 0;
        for (int i = 0; i < r.abort_idle; i++) {
          low();
          if (dut_->o_sts_valid) fail("o_valid after the abort");
          high();
        }
        finish_run();
        return errors_ == 0;
      }
      if (taken == words) break;
      high();
    }

    if (r.end == End::kSameCycle) return errors_ == 0;
    if (r.end == End::kNextCycle) {
      high();
      return errors_ == 0;
    }

    // Nothing more after the last word, whatever the key and IV do now
    high();
    set_wide(dut_->i_sts_key, random_block());
    set_iv(random_iv());
    dut_->i_sts_ready = 1;
    for (int i = 0; i < 4; i++) {
      low();
      if (dut_->o_sts_valid) fail("word offered after the last one");
      high();
    }
    if (r.ready == Ready::kAlways && cycles != words + first_valid - 1) {
      fail(std::to_string(cycles) + " cycles for " + std::to_string(words) + " words");
    }
    finish_run();
    return errors_ == 0;
  }

  // Start and abort in one cycle: nothing is offered, and the next start runs normally
  bool sts_start_abort() {
    errors_ = 0;
    set_wide(dut_->i_sts_key, random_block());
    set_iv(random_iv());
    dut_->i_sts_start = 1;
    dut_->i_sts_abort = 1;
    dut_->i_sts_ready = 1;
    low();
    high();
    dut_->i_sts_start = 0;
    dut_->i_sts_abort = 0;
    for (int i = 0; i < 3 * kAesLatency; i++) {
      low();
      if (dut_->o_sts_valid) fail("o_valid after start with abort");
      high();
    }
    return errors_ == 0;
  }

  void sts_idle(int cycles) {
    dut_->i_sts_start = 0;
    dut_->i_sts_abort = 0;
    for (int i = 0; i < cycles; i++) {
      low();
      if (dut_->o_sts_valid) fail("o_valid while idle");
      high();
    }
  }

 private:
  bool next_ready(const StsRun& r, int& stall_left) {
    switch (r.ready) {
      case Ready::kAlways:
        return true;
      case Ready::kRandom:
        return rand_int(0, 99) < r.ready_percent;
      case Ready::kStalls:
        if (stall_left > 0) {
          stall_left--;
          return false;
        }
        if (rand_int(0, 999) == 0) stall_left = rand_int(200, 3000);
        return rand_int(0, 99) < r.ready_percent;
    }
    return true;
  }

  void finish_run() {
    dut_->i_sts_ready = 0;
    dut_->i_sts_abort = 0;
    dut_->i_sts_start = 0;
  }

  void idle_inputs() {
    dut_->i_aes_start = 0;
    dut_->i_aes_abort = 0;
    dut_->i_sts_start = 0;
    dut_->i_sts_abort = 0;
    dut_->i_sts_ready = 0;
  }

  // Byte 0 of a vector sits in its top bits
  template <typename Wide>
  static void set_wide(Wide& port, const Block& bytes) {
    for (int w = 0; w < 4; w++) port[w] = 0;
    for (int i = 0; i < 16; i++) {
      int lo = 8 * (15 - i);
      port[lo / 32] |= static_cast<uint32_t>(bytes[i]) << (lo % 32);
    }
  }

  template <typename Wide>
  static Block get_wide(const Wide& port) {
    Block bytes;
    for (int i = 0; i < 16; i++) {
      int lo = 8 * (15 - i);
      bytes[i] = static_cast<uint8_t>(port[lo / 32] >> (lo % 32));
    }
    return bytes;
  }

  void set_iv(const Iv& iv) {
    for (int w = 0; w < 3; w++) dut_->i_sts_iv[w] = 0;
    for (int i = 0; i < 12; i++) {
      int lo = 8 * (11 - i);
      dut_->i_sts_iv[lo / 32] |= static_cast<uint32_t>(iv[i]) << (lo % 32);
    }
  }

  void cycle() {
    low();
    high();
  }

  void low() {
    dut_->i_clk = 0;
    dut_->eval();
  }

  void high() {
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
  }

  void fail(const std::string& what) {
    errors_++;
    if (errors_ <= 10) printf("  %s\n", what.c_str());
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_sts_tb> dut_;
  std::mt19937 rng_;
  Block aes_result_{};
  int errors_ = 0;
  int first_latency_ = -1;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Count assertion failures instead of stopping, and report them at the end
  context->errorLimit(1000000);
  Tally tally;
  Aes128 aes;

  // Check the software AES against FIPS-197 and the counter stream against SP 800-38A F.5.1
  {
    bool ok = aes.sbox(0x00) == 0x63 && aes.sbox(0x53) == 0xED && aes.sbox(0xFF) == 0x16;
    ok = ok && aes.encrypt(from_hex("000102030405060708090a0b0c0d0e0f"), from_hex("00112233445566778899aabbccddeeff")) ==
                   from_hex("69c4e0d86a7b0430d8cdb78070b4c55a");
    ok = ok && aes.encrypt(from_hex("2b7e151628aed2a6abf7158809cf4f3c"), from_hex("3243f6a8885a308d313198a2e0370734")) ==
                   from_hex("3925841d02dc09fbdc118597196a0b32");
    Block nonce = from_hex("f0f1f2f3f4f5f6f7f8f9fafbfcfdfeff");
    Iv iv;
    for (int i = 0; i < 12; i++) iv[i] = nonce[i];
    std::vector<uint8_t> ks = keystream(aes, from_hex("2b7e151628aed2a6abf7158809cf4f3c"), iv, 0xfcfdfeffu, 2);
    ok = ok && to_hex(ks.data(), 32) == "ec8cdf7398607cb0f2d21675ea9ea1e4362b7c3c6773516318a077d7fc5073ae";
    tally.record("bench AES: FIPS-197 vectors and SP 800-38A counter blocks", ok);
  }

  Bench bench(context.get(), 0x57514);
  auto rand_int = [&](int lo, int hi) { return bench.rand_int(lo, hi); };
  bench.reset_both(3);

  // STS started in the first cycle after reset, before anything else runs
  {
    StsRun r;
    r.key = bench.random_block();
    r.iv = bench.random_iv();
    bool ok = bench.sts_run(aes, r, false);
    tally.record("STS 1 segment started in the first cycle after reset", ok);
    printf("  first word %d cycles after i_start\n", bench.first_latency());
  }

  // AES: FIPS-197 Appendix C.1, in the first cycle after the reset above
  {
    Block key = from_hex("000102030405060708090a0b0c0d0e0f");
    Block in = from_hex("00112233445566778899aabbccddeeff");
    bool ok = bench.aes_block(key, in, from_hex("69c4e0d86a7b0430d8cdb78070b4c55a"));
    bench.aes_idle(5);
    tally.record("AES FIPS-197 C.1", ok);
  }

  // AES: random keys and blocks, starts at random spacing including the done cycle itself
  {
    constexpr int kBlocks = 4000;
    int bad = 0;
    int back_to_back = 0;
    for (int i = 0; i < kBlocks; i++) {
      Block key = bench.random_block();
      Block in = bench.random_block();
      if (!bench.aes_block(key, in, aes.encrypt(key, in))) bad++;
      int gap = rand_int(0, 3) == 0 ? 0 : rand_int(1, 6);
      if (gap == 0) {
        back_to_back++;
      } else {
        bench.aes_idle(gap - 1);
      }
      if ((i + 1) % 1000 == 0) printf("  %d random blocks, %d mismatched\n", i + 1, bad);
    }
    bench.aes_idle(2);
    tally.record("AES " + std::to_string(kBlocks) + " random blocks, " + std::to_string(back_to_back) +
                     " started in the done cycle",
                 bad == 0);
  }

  // AES: abort in every cycle of a block, then a correct block in the next cycle
  {
    bool ok = true;
    for (int at = 0; at <= kAesLatency; at++) {
      ok = bench.aes_abort(at, 2 * kAesLatency) && ok;
      Block key = bench.random_block();
      Block in = bench.random_block();
      ok = bench.aes_block(key, in, aes.encrypt(key, in)) && ok;
      bench.aes_idle(1);
    }
    // Start in the cycle right after an abort
    {
      ok = bench.aes_abort(rand_int(1, kAesLatency - 1), 0) && ok;
      Block key = from_hex("2b7e151628aed2a6abf7158809cf4f3c");
      Block in = from_hex("3243f6a8885a308d313198a2e0370734");
      ok = bench.aes_block(key, in, from_hex("3925841d02dc09fbdc118597196a0b32")) && ok;
      bench.aes_idle(1);
    }
    tally.record("AES abort in each cycle 0 to 11, then a correct block", ok);
  }

  // AES: reset in mid-block, start in the first cycle after it
  {
    bool ok = true;
    for (int at : {1, 5, 10}) {
      ok = bench.aes_reset(at) && ok;
      Block key = bench.random_block();
      Block in = bench.random_block();
      ok = bench.aes_block(key, in, aes.encrypt(key, in)) && ok;
      bench.aes_idle(1);
    }
    tally.record("AES reset in mid-block, start in the first cycle after it", ok);
  }

  // STS: every segment count, ready high every cycle
  for (int code = 0; code < 3; code++) {
    StsRun r;
    r.code = code;
    r.key = bench.random_block();
    r.iv = bench.random_iv();
    bool ok = bench.sts_run(aes, r, false);
    bench.sts_idle(rand_int(0, 5));
    tally.record("STS " + std::to_string(segments_of(code)) + " segments, ready every cycle", ok);
  }

  // STS: random backpressure
  for (int percent : {20, 55, 90}) {
    for (int code = 0; code < 3; code++) {
      if (percent == 20 && code == 2) continue;
      StsRun r;
      r.code = code;
      r.key = bench.random_block();
      r.iv = bench.random_iv();
      r.ready = Ready::kRandom;
      r.ready_percent = percent;
      bool ok = bench.sts_run(aes, r, false);
      bench.sts_idle(rand_int(0, 5));
      tally.record("STS " + std::to_string(segments_of(code)) + " segments, ready " + std::to_string(percent) + "%",
                   ok);
    }
  }

  // STS: long stalls between runs of ready
  for (int code : {1, 2}) {
    StsRun r;
    r.code = code;
    r.key = bench.random_block();
    r.iv = bench.random_iv();
    r.ready = Ready::kStalls;
    r.ready_percent = 95;
    bool ok = bench.sts_run(aes, r, false);
    bench.sts_idle(2);
    tally.record("STS " + std::to_string(segments_of(code)) + " segments, stalls of 200 to 3000 cycles", ok);
  }

  // STS: next start in the cycle the last word is taken, and in the cycle after it, with a new key
  {
    StsRun first;
    first.code = 0;
    first.key = bench.random_block();
    first.iv = bench.random_iv();
    first.end = End::kSameCycle;
    bool ok = bench.sts_run(aes, first, false);
    StsRun second;
    second.code = 1;
    second.key = bench.random_block();
    second.iv = bench.random_iv();
    second.ready = Ready::kRandom;
    second.ready_percent = 80;
    second.end = End::kNextCycle;
    ok = bench.sts_run(aes, second, true) && ok;
    StsRun third;
    third.code = 0;
    third.key = bench.random_block();
    third.iv = second.iv;
    ok = bench.sts_run(aes, third, false) && ok;
    tally.record("STS restart in the last word's cycle and in the cycle after it, new key", ok);
  }

  // STS: abort in gaps and segments, then a new key that must restart at block 0
  struct AbortCase {
    const char* where;
    int code;
    int64_t lo;
    int64_t hi;
  };
  const int64_t seg = kSegmentWords + kGapWords;
  const AbortCase aborts[] = {
      {"while block 0 is computed", 0, 0, 0},
      {"in the leading gap", 1, 1, kGapWords - 1},
      {"in segment 0", 0, kGapWords, kGapWords + kSegmentWords - 1},
      {"in the gap after segment 0", 1, kGapWords + kSegmentWords, seg + kGapWords - 1},
      {"in segment 1", 1, seg + kGapWords, seg + kGapWords + kSegmentWords - 1},
      {"in segment 3", 2, 3 * seg + kGapWords, 3 * seg + kGapWords + kSegmentWords - 1},
      {"in the trailing gap", 2, 4 * seg, 4 * seg + kGapWords - 2},
      {"on the last word", 0, seg + kGapWords - 1, seg + kGapWords - 1},
  };
  bool start_at_once = false;
  for (const AbortCase& a : aborts) {
    start_at_once = !start_at_once;
    StsRun r;
    r.code = a.code;
    r.key = bench.random_block();
    r.iv = bench.random_iv();
    r.ready = Ready::kRandom;
    r.ready_percent = 85;
    r.abort_at = a.lo + rand_int(0, static_cast<int>(a.hi - a.lo));
    r.abort_idle = start_at_once ? 0 : 3 * kAesLatency;
    bool ok = bench.sts_run(aes, r, false);
    StsRun next;
    next.code = rand_int(0, 2);
    next.key = bench.random_block();
    next.iv = r.iv;
    next.ready = Ready::kRandom;
    next.ready_percent = 90;
    ok = bench.sts_run(aes, next, false) && ok;
    tally.record(std::string("STS abort ") + a.where + " after " + std::to_string(r.abort_at) +
                     " words, restart with a new key " + (start_at_once ? "in the next cycle" : "later"),
                 ok);
  }

  // STS: start and abort in the same cycle
  {
    bool ok = bench.sts_start_abort();
    StsRun r;
    r.code = 0;
    r.key = bench.random_block();
    r.iv = bench.random_iv();
    ok = bench.sts_run(aes, r, false) && ok;
    tally.record("STS start with abort in the same cycle, then a normal start", ok);
  }

  // STS: reset in mid-stream, start in the first cycle after it
  for (int64_t at : {static_cast<int64_t>(0), static_cast<int64_t>(kGapWords + rand_int(0, kSegmentWords - 1)),
                     static_cast<int64_t>(kGapWords + kSegmentWords + rand_int(0, kGapWords - 1))}) {
    StsRun r;
    r.code = 1;
    r.key = bench.random_block();
    r.iv = bench.random_iv();
    r.ready = Ready::kRandom;
    r.ready_percent = 75;
    r.reset_at = at;
    bool ok = bench.sts_run(aes, r, false);
    StsRun next;
    next.code = rand_int(0, 2);
    next.key = bench.random_block();
    next.iv = bench.random_iv();
    ok = bench.sts_run(aes, next, true) && ok;
    tally.record("STS reset after " + std::to_string(at) + " words, start in the first cycle after it", ok);
  }

  int assertion_failures = context->errorCount();
  tally.record("no assertion failed", assertion_failures == 0);
  al_coverage_dump(context.get(), "sts");
  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
