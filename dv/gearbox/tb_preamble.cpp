// Preamble generator testbench

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_preamble_gen.h"
#include "al_model.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

constexpr int kCodes = 18;
constexpr int kSeqLen = 127;
constexpr int kSfdSymbols = 8;
constexpr uint8_t kWordPos = 0x01;
constexpr uint8_t kWordNeg = 0x03;

// Degree-7 polynomials by code index, from the specification's list
constexpr uint16_t kPolys[kCodes] = {0x83, 0x89, 0x8F, 0x91, 0x9D, 0xA7, 0xAB, 0xB9, 0xBF,
                                     0xC1, 0xCB, 0xD3, 0xD5, 0xE5, 0xEF, 0xF1, 0xF7, 0xFD};

// Run the recurrence over a window of the last seven elements
std::vector<int> msequence(int code, int length) {
  uint16_t poly = kPolys[code];
  std::vector<int> a;
  uint32_t window = 0x7F;  // bit i holds a_{n+i}
  for (int n = 0; n < length; n++) {
    a.push_back(window & 1);
    uint32_t next = __builtin_parity(window & poly & 0x7F);
    window = (window >> 1) | (next << 6);
  }
  return a;
}

// Words of a whole preamble and SFD, one element each
std::vector<uint8_t> expected_words(int code, int repeats, uint8_t sfd) {
  std::vector<int> a = msequence(code, kSeqLen);
  std::vector<uint8_t> words;
  for (int s = 0; s < repeats + kSfdSymbols; s++) {
    bool negate = s >= repeats && ((sfd >> (s - repeats)) & 1);
    for (int n = 0; n < kSeqLen; n++) words.push_back((a[n] ^ negate) ? kWordPos : kWordNeg);
  }
  return words;
}

struct Tally {
  int passed = 0;
  int failed = 0;
  void record(const std::string& name, bool ok) {
    printf("%s: %s\n", ok ? "PASS" : "FAIL", name.c_str());
    fflush(stdout);
    ok ? passed++ : failed++;
  }
};

struct Run {
  int code = 0;
  int repeats = 16;
  uint8_t sfd = 1;
  int ready_percent = 100;
  int64_t abort_at = -1;  // words taken before the abort
  int64_t reset_at = -1;  // words taken before the reset
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Val_preamble_gen>(context_);
  }

  ~Bench() { dut_->final(); }

  void reset(int cycles) {
    dut_->i_rst_n = 0;
    dut_->i_start = 0;
    dut_->i_abort = 0;
    dut_->i_ready = 0;
    for (int i = 0; i < cycles; i++) {
      tick();
      if (dut_->o_valid && i > 0) fail("o_valid in reset");
    }
    dut_->i_rst_n = 1;
  }

  // Start a frame in this cycle and take its words; true when all checks held
  bool run(const Run& r) {
    errors_ = 0;
    std::vector<uint8_t> expect = expected_words(r.code, r.repeats, r.sfd);
    dut_->i_code_index = r.code;
    dut_->i_preamble_len = r.repeats;
    dut_->i_sfd_pol = r.sfd;
    dut_->i_start = 1;
    dut_->i_abort = 0;
    dut_->i_ready = 0;
    tick();
    dut_->i_start = 0;

    size_t taken = 0;
    int64_t cycles = 0;
    int64_t first_valid = -1;
    bool held = false;
    uint8_t held_chips = 0;
    bool held_last = false;
    int64_t watchdog = static_cast<int64_t>(expect.size()) * 20 + 100;

    while (taken < expect.size()) {
      if (++cycles > watchdog) {
        fail("watchdog expired after " + std::to_string(taken) + " words");
        return false;
      }
      bool ready = std::uniform_int_distribution<int>(0, 99)(rng_) < r.ready_percent;
      bool abort = r.abort_at >= 0 && static_cast<int64_t>(taken) == r.abort_at;
      bool reset = r.reset_at >= 0 && static_cast<int64_t>(taken) == r.reset_at;
      dut_->i_ready = ready;
      dut_->i_abort = abort;
      dut_->i_clk = 0;
      dut_->eval();

      // Check the offered word
      bool valid = dut_->o_valid;
      uint8_t chips = dut_->o_chips;
      bool last = dut_->o_last;
      if (held && (!valid || chips != held_chips || last != held_last)) fail("word changed before it was taken");
      if (valid && first_valid < 0) first_valid = cycles;
      if (r.ready_percent == 100 && first_valid >= 0 && !valid) fail("bubble with i_ready high");
      if (valid && ready) {
        if (chips != expect[taken]) {
          fail("word " + std::to_string(taken) + " is " + std::to_string(chips) + ", expected " +
               std::to_string(expect[taken]));
        }
        if (last != (taken + 1 == expect.size())) fail("o_last wrong at word " + std::to_string(taken));
        taken++;
      }
      held = valid && !ready && !abort;
      held_chips = chips;
      held_last = last;

      if (reset) {
        dut_->i_rst_n = 0;
        tick();
        dut_->i_rst_n = 1;
        return check_idle("after reset") && errors_ == 0;
      }
      tick_high();
      if (abort) {
        dut_->i_abort = 0;
        return check_idle("after abort") && errors_ == 0;
      }
    }

    // Nothing more until the next start
    dut_->i_ready = 1;
    for (int i = 0; i < 4; i++) {
      dut_->i_clk = 0;
      dut_->eval();
      if (dut_->o_valid) fail("word offered after the last one");
      tick_high();
    }
    if (r.ready_percent == 100 && cycles > static_cast<int64_t>(expect.size()) + 2) {
      fail("took " + std::to_string(cycles) + " cycles for " + std::to_string(expect.size()) + " words");
    }
    return errors_ == 0;
  }

 private:
  bool check_idle(const char* when) {
    dut_->i_clk = 0;
    dut_->eval();
    if (dut_->o_valid) fail(std::string("o_valid ") + when);
    return true;
  }

  void tick() {
    dut_->i_clk = 0;
    dut_->eval();
    tick_high();
  }

  void tick_high() {
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
  }

  void fail(const std::string& what) {
    errors_++;
    if (errors_ <= 10) printf("  %s\n", what.c_str());
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_preamble_gen> dut_;
  std::mt19937 rng_;
  int errors_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Count assertion failures instead of stopping, and report them at the end
  context->errorLimit(1000000);
  Tally tally;
  std::mt19937 rng(1220);
  auto rand_int = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };

  // Check the bench's own sequences and the reference model's symbol
  for (int code = 0; code < kCodes; code++) {
    std::vector<int> a = msequence(code, 2 * kSeqLen);
    int ones = 0;
    bool periodic = true;
    bool constant = true;
    for (int n = 0; n < kSeqLen; n++) {
      ones += a[n];
      periodic = periodic && a[n] == a[n + kSeqLen];
      constant = constant && a[n] == a[0];
    }
    std::vector<int8_t> model = al::preamble_symbol(code);
    bool model_ok = model.size() == 4 * kSeqLen;
    for (int n = 0; model_ok && n < kSeqLen; n++) {
      model_ok = model[4 * n] == (a[n] ? 1 : -1) && model[4 * n + 1] == 0 && model[4 * n + 2] == 0 &&
                 model[4 * n + 3] == 0;
    }
    bool ok = ones == 64 && periodic && !constant && model_ok;
    if (!ok) printf("  code %d: %d ones, periodic %d, model %d\n", code, ones, periodic, model_ok);
    tally.record("code " + std::to_string(code) + " sequence: period 127, 64 ones, model agrees", ok);
  }

  Bench bench(context.get(), 5);
  bench.reset(3);

  // Every code index at the shortest preamble, started in the first cycle after reset
  for (int code = 0; code < kCodes; code++) {
    Run r;
    r.code = code;
    r.sfd = static_cast<uint8_t>(rand_int(1, 255));
    tally.record("code " + std::to_string(code) + ", R 16", bench.run(r));
  }

  // SFD patterns
  for (uint8_t sfd : {0x01, 0x80, 0xFF, 0xAA, 0x55, 0x3C}) {
    Run r;
    r.code = rand_int(0, kCodes - 1);
    r.sfd = sfd;
    char name[64];
    snprintf(name, sizeof name, "SFD 0x%02X", sfd);
    tally.record(name, bench.run(r));
  }

  // Longest preamble
  {
    Run r;
    r.code = 17;
    r.repeats = 1024;
    r.sfd = 0x96;
    tally.record("code 17, R 1024", bench.run(r));
  }

  // Backpressure
  for (int percent : {10, 50, 90}) {
    Run r;
    r.code = rand_int(0, kCodes - 1);
    r.repeats = rand_int(16, 40);
    r.sfd = static_cast<uint8_t>(rand_int(1, 255));
    r.ready_percent = percent;
    tally.record("i_ready " + std::to_string(percent) + "%", bench.run(r));
  }

  // Abort anywhere, then start again in the next cycle
  for (int i = 0; i < 6; i++) {
    Run r;
    r.code = rand_int(0, kCodes - 1);
    r.ready_percent = 70;
    r.abort_at = i == 0 ? 0 : rand_int(1, (16 + 8) * kSeqLen - 1);
    bool ok = bench.run(r);
    Run next;
    next.code = rand_int(0, kCodes - 1);
    next.sfd = static_cast<uint8_t>(rand_int(1, 255));
    ok = bench.run(next) && ok;
    tally.record("abort after " + std::to_string(r.abort_at) + " words, restart", ok);
  }

  // Reset in mid-frame, then start in the first cycle after it
  for (int i = 0; i < 3; i++) {
    Run r;
    r.code = rand_int(0, kCodes - 1);
    r.ready_percent = 60;
    r.reset_at = rand_int(0, (16 + 8) * kSeqLen - 1);
    bool ok = bench.run(r);
    Run next;
    next.code = rand_int(0, kCodes - 1);
    ok = bench.run(next) && ok;
    tally.record("reset after " + std::to_string(r.reset_at) + " words, restart", ok);
  }

  int assertion_failures = context->errorCount();
  tally.record("no assertion failed", assertion_failures == 0);
  al_coverage_dump(context.get(), "preamble");
  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
