// Coding chain testbench: builder, RS encoder, convolutional encoder and mapper

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_coding_chain.h"
#include "al_model.h"
#include "coding_ref.h"
#include "verilated.h"
#include "../common/pair_bench.h"
#include "../cov/coverage_dump.h"

using coding_ref::Frame;
using coding_ref::Pair;
using coding_ref::Sym;
using coding_ref::Word;

namespace {

constexpr uint64_t kWatchdogCycles = 60000000;
constexpr int kStallLimit = 400;
constexpr int kQuietCycles = 24;
constexpr int kMaxReports = 4;
constexpr int kBufWords = 256;

struct Bench : pair_bench::Core<Val_coding_chain> {
  std::mt19937 rng{0x5eed0002};

  // TX buffers and the read port
  std::array<std::array<uint32_t, kBufWords>, 2> mem{};
  bool rd_pending = false;
  int rd_sel = 0;
  int rd_addr = 0;
  std::array<int, kBufWords> reads{};
  int wrong_buffer_reads = 0;

  // Frame being checked
  Frame frame;
  std::vector<Sym> want_build;
  std::vector<Sym> want_rs;
  std::vector<Pair> want_conv;
  std::vector<Word> want_words;
  size_t got_build = 0;
  size_t got_rs = 0;
  size_t got_conv = 0;
  size_t got_words = 0;
  int errors = 0;
  int bubbles = 0;
  int stall = 0;
  double ready_prob = 1.0;

  Bench(int argc, char** argv) : Core(argc, argv, kWatchdogCycles) {
    for (auto& buf : mem) {
      for (auto& w : buf) w = static_cast<uint32_t>(rng());
    }
  }

  void mismatch(const std::string& what) {
    if (errors < kMaxReports) {
      std::printf("  mismatch cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
    }
    errors++;
  }

  std::string describe(const Frame& f) const {
    char text[160];
    std::snprintf(text, sizeof text, "P=%d hdr=%d L=%d burst=%d buf=%d seed=%04x seq=%d block=%d@%d", f.psdu_len,
                  f.auto_hdr, coding_ref::payload_len_chips(f.sym_len), f.burst, f.buffer, f.scr_seed, f.seq,
                  f.resp_enable, f.resp_offset);
    return text;
  }

  void buffer_bytes(int buffer, std::vector<uint8_t>& bytes) const {
    bytes.resize(4 * kBufWords);
    for (int w = 0; w < kBufWords; w++) {
      for (int b = 0; b < 4; b++) bytes[static_cast<size_t>(4 * w + b)] = static_cast<uint8_t>(mem[buffer][w] >> (8 * b));
    }
  }

  // Expected streams of a frame, and the reference model's chips beside them
  void expect_frame(const Frame& f) {
    frame = f;
    std::vector<uint8_t> bytes;
    buffer_bytes(f.buffer, bytes);
    coding_ref::insert_response_block(f, bytes);
    want_build = coding_ref::builder_symbols(f, bytes.data());
    want_rs = coding_ref::rs_stream(want_build);
    want_conv = coding_ref::conv_stream(want_rs);
    want_words = coding_ref::mapper_words(want_conv, f);
    got_build = got_rs = got_conv = got_words = 0;
    errors = 0;
    bubbles = 0;
    stall = 0;
    reads.fill(0);
    wrong_buffer_reads = 0;
    cross_check_model(f, bytes);
  }

  void cross_check_model(const Frame& f, const std::vector<uint8_t>& bytes) {
    al::Desc d;
    d.timing = al::kAtTime;
    d.buffer = f.buffer;
    d.psdu_len = f.psdu_len;
    d.auto_hdr = f.auto_hdr;
    d.tag_id = f.tag_id;
    d.sym_len = f.sym_len;
    d.burst_mode = f.burst;
    d.preamble_len = 16;
    d.code_index = 0;
    d.sfd = 0x01;
    d.sts_mode = f.sts_mode;
    d.sts_segments = f.sts_segments;
    d.scr_seed = f.scr_seed;
    std::vector<int8_t> model = al::frame_chips(d, bytes.data(), f.seq);
    size_t skip = al::rmarker_chip_index(d);
    bool same = model.size() == skip + 4 * want_words.size();
    for (size_t w = 0; same && w < want_words.size(); w++) {
      for (size_t j = 0; j < 4; j++) same = same && model[skip + 4 * w + j] == want_words[w].chips[j];
    }
    if (same) passed++;
    else fail("bench chain and reference model disagree for " + describe(f));
  }

  // One clock: drive, check every link that transfers, then the rising edge
  void step(bool rst_n, bool start, bool abort) {
    dut->i_rst_n = rst_n;
    dut->i_start = start;
    dut->i_abort = abort;
    dut->i_ready = std::uniform_real_distribution<>(0, 1)(rng) < ready_prob;
    dut->i_buf_rd_data = rd_pending ? mem[rd_sel][rd_addr] : static_cast<uint32_t>(rng());
    settle();

    bool live = rst_n && !abort;
    bool any = false;
    if (live && dut->o_build_valid && dut->o_build_ready) {
      any = true;
      check_sym("builder", want_build, got_build, dut->o_build_sym);
    }
    if (live && dut->o_rs_valid && dut->o_rs_ready) {
      any = true;
      check_sym("rs", want_rs, got_rs, dut->o_rs_sym);
    }
    if (live && dut->o_conv_valid && dut->o_conv_ready) {
      any = true;
      check_pair(dut->o_conv_coded);
    }
    if (live && dut->o_valid && dut->i_ready) {
      any = true;
      check_word(dut->o_chips, dut->o_last);
    }
    if (live && !dut->o_valid && got_words > 0 && got_words < want_words.size()) bubbles++;
    if (abort && dut->o_valid) fail("mapper word offered in the abort cycle");
    stall = any ? 0 : stall + 1;

    // Capture a read for the next cycle
    rd_pending = live && dut->o_buf_rd_en;
    if (rd_pending) {
      rd_sel = dut->o_buf_rd_sel;
      rd_addr = dut->o_buf_rd_addr;
      if (rd_sel != frame.buffer) wrong_buffer_reads++;
      reads[static_cast<size_t>(rd_addr)]++;
    }

    edge();
  }

  void check_sym(const char* link, const std::vector<Sym>& want, size_t& index, uint32_t raw) {
    Sym got{static_cast<uint8_t>(raw & 0x3F), (raw & 0x100) != 0, (raw & 0x80) != 0, (raw & 0x40) != 0};
    if (index >= want.size()) {
      mismatch(std::string(link) + ": extra symbol");
      return;
    }
    const Sym& w = want[index];
    if (!(got == w)) {
      char text[160];
      std::snprintf(text, sizeof text, "%s symbol %zu: %02x phr %d bl %d sl %d, expected %02x phr %d bl %d sl %d", link,
                    index, got.data, got.phr, got.block_last, got.section_last, w.data, w.phr, w.block_last,
                    w.section_last);
      mismatch(text);
    }
    index++;
  }

  void check_pair(uint32_t raw) {
    Pair got{static_cast<uint8_t>(raw & 1), static_cast<uint8_t>((raw >> 1) & 1), (raw & 8) != 0, (raw & 4) != 0};
    if (got_conv >= want_conv.size()) {
      mismatch("conv: extra pair");
      return;
    }
    const Pair& w = want_conv[got_conv];
    if (!(got == w)) {
      char text[160];
      std::snprintf(text, sizeof text, "conv pair %zu: g0 %d g1 %d phr %d sl %d, expected g0 %d g1 %d phr %d sl %d",
                    got_conv, got.g0, got.g1, got.phr, got.section_last, w.g0, w.g1, w.phr, w.section_last);
      mismatch(text);
    }
    got_conv++;
  }

  void check_word(uint32_t raw, bool last) {
    Word got{};
    for (int j = 0; j < 4; j++) {
      unsigned c = (raw >> (2 * j)) & 3;
      got.chips[j] = c == 1 ? 1 : c == 3 ? -1 : c == 0 ? 0 : 99;
    }
    got.last = last;
    if (got_words >= want_words.size()) {
      mismatch("mapper: extra word");
      return;
    }
    const Word& w = want_words[got_words];
    if (!(got == w)) {
      char text[160];
      std::snprintf(text, sizeof text, "word %zu: %d %d %d %d last %d, expected %d %d %d %d last %d", got_words,
                    got.chips[0], got.chips[1], got.chips[2], got.chips[3], got.last, w.chips[0], w.chips[1],
                    w.chips[2], w.chips[3], w.last);
      mismatch(text);
    }
    got_words++;
  }

  void set_context(const Frame& f) {
    dut->i_psdu_len = static_cast<uint16_t>(f.psdu_len);
    dut->i_auto_hdr = f.auto_hdr;
    dut->i_tag_id = f.tag_id;
    dut->i_buffer = static_cast<uint8_t>(f.buffer);
    dut->i_sym_len = static_cast<uint8_t>(f.sym_len);
    dut->i_burst_mode = static_cast<uint8_t>(f.burst);
    dut->i_sts_mode = static_cast<uint8_t>(f.sts_mode);
    dut->i_sts_segments = static_cast<uint8_t>(f.sts_segments);
    dut->i_scr_seed = f.scr_seed;
    dut->i_seq = f.seq;
    dut->i_resp_enable = f.resp_enable;
    dut->i_resp_offset = static_cast<uint16_t>(f.resp_offset);
    dut->i_poll_time = f.poll_time;
    dut->i_t_r = f.t_r;
    dut->i_poll_cfo = static_cast<uint16_t>(f.cfo) & 0xFFF;
  }

  // Start a frame and run it to its last word, then check that the chain is quiet
  void run_frame(const Frame& f, double ready) {
    for (auto& w : mem[f.buffer]) w = static_cast<uint32_t>(rng());
    expect_frame(f);
    set_context(f);
    ready_prob = ready;
    step(true, true, false);
    while (got_words < want_words.size() && stall < kStallLimit) step(true, false, false);
    for (int i = 0; i < kQuietCycles; i++) step(true, false, false);
    judge(f, ready >= 1.0);
  }

  void judge(const Frame& f, bool full_rate) {
    if (got_build != want_build.size() || got_rs != want_rs.size() || got_conv != want_conv.size() ||
        got_words != want_words.size()) {
      char text[200];
      std::snprintf(text, sizeof text, "counts builder %zu/%zu rs %zu/%zu conv %zu/%zu words %zu/%zu", got_build,
                    want_build.size(), got_rs, want_rs.size(), got_conv, want_conv.size(), got_words,
                    want_words.size());
      mismatch(text);
    }

    // Each buffer word of the frame is read exactly once
    int data_bytes = f.psdu_len == 0 ? 0 : f.psdu_len - 2 - (f.auto_hdr ? 3 : 0);
    int words = (data_bytes + 3) / 4;
    for (int a = 0; a < kBufWords; a++) {
      if (reads[static_cast<size_t>(a)] != (a < words ? 1 : 0)) {
        mismatch("buffer word " + std::to_string(a) + " read " + std::to_string(reads[static_cast<size_t>(a)]) +
                 " times");
        break;
      }
    }
    if (wrong_buffer_reads) mismatch("read from the other buffer");
    if (full_rate && bubbles) mismatch(std::to_string(bubbles) + " idle cycles inside the frame at full rate");

    if (errors == 0) {
      passed++;
      std::printf("  ok   %s, %zu words\n", describe(f).c_str(), want_words.size());
    } else {
      fail(describe(f) + ": " + std::to_string(errors) + " errors");
    }
  }

  // Abort or reset at a random point, then a frame in the first cycle after it
  void interrupt_frame(const Frame& f, const Frame& next, bool use_reset) {
    for (auto& w : mem[f.buffer]) w = static_cast<uint32_t>(rng());
    expect_frame(f);
    set_context(f);
    ready_prob = 0.8;
    step(true, true, false);
    size_t span = std::min<size_t>(want_words.size(), 20000);
    size_t target = rng() % span;
    int extra = static_cast<int>(rng() % 8);
    while (got_words < target && stall < kStallLimit) step(true, false, false);
    for (int i = 0; i < extra; i++) step(true, false, false);
    std::printf("  %s with %zu of %zu words out\n", use_reset ? "reset" : "abort", got_words, want_words.size());
    if (errors) fail(describe(f) + ": " + std::to_string(errors) + " errors before the interruption");
    if (use_reset) {
      int hold = 1 + static_cast<int>(rng() % 3);
      for (int i = 0; i < hold; i++) step(false, false, false);
    } else {
      step(true, false, true);
    }

    // Every link is idle in the first cycle after
    dut->i_rst_n = 1;
    dut->i_start = 0;
    dut->i_abort = 0;
    settle();
    if (dut->o_build_valid || dut->o_rs_valid || dut->o_conv_valid || dut->o_valid) {
      fail(std::string("chain not idle after ") + (use_reset ? "reset" : "abort"));
    } else {
      passed++;
    }
    rd_pending = false;
    run_frame(next, 0.7);
  }

  Frame random_frame(int max_len) {
    Frame f;
    f.sym_len = static_cast<int>(rng() % 3);
    f.burst = static_cast<int>(rng() % 2);
    f.auto_hdr = (rng() & 1) != 0;
    int min_len = f.auto_hdr ? 5 : 2;
    f.psdu_len = (rng() % 6 == 0) ? 0 : min_len + static_cast<int>(rng() % static_cast<unsigned>(max_len - min_len + 1));
    f.buffer = static_cast<int>(rng() & 1);
    f.tag_id = static_cast<uint16_t>(rng());
    f.seq = static_cast<uint8_t>(rng());
    f.scr_seed = static_cast<uint16_t>(1 + rng() % 0x7FFF);
    f.sts_segments = static_cast<int>(rng() % 3);
    return f;
  }

  // A frame carrying the response block, placed anywhere between the header and the FCS
  Frame response_frame(int max_len) {
    Frame f = random_frame(max_len);
    const int head = f.auto_hdr ? 3 : 0;
    if (f.psdu_len < head + 14) f.psdu_len = head + 14 + static_cast<int>(rng() % 20);
    f.resp_enable = true;
    f.resp_offset = head + static_cast<int>(rng() % static_cast<unsigned>(f.psdu_len - 14 - head + 1));
    f.poll_time = (static_cast<uint64_t>(rng()) << 8 ^ rng()) & 0xFFFFFFFFFFull;
    f.t_r = (static_cast<uint64_t>(rng()) << 8 ^ rng()) & 0xFFFFFFFFFFull;
    f.cfo = static_cast<int16_t>(static_cast<int>(rng() % 4096) - 2048);
    return f;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench b(argc, argv);

  std::printf("coding: reset\n");
  for (int i = 0; i < 4; i++) b.step(false, false, false);
  for (int i = 0; i < 4; i++) b.step(true, false, false);

  // Every symbol length and burst mode over the listed PSDU lengths
  struct Case {
    int len;
    bool hdr;
  };
  const std::vector<Case> cases = {{0, false}, {3, false}, {4, false}, {5, true},    {5, false},
                                   {42, false}, {42, true}, {330, true}, {330, false}, {1023, true},
                                   {1023, false}};
  std::printf("coding: directed frames\n");
  int n = 0;
  for (int sym_len = 0; sym_len < 3; sym_len++) {
    for (int burst = 0; burst < 2; burst++) {
      for (const Case& c : cases) {
        Frame f;
        f.psdu_len = c.len;
        f.auto_hdr = c.hdr;
        f.sym_len = sym_len;
        f.burst = burst;
        f.buffer = n & 1;
        f.tag_id = static_cast<uint16_t>(0xA5C3 + 0x101 * n);
        f.seq = static_cast<uint8_t>(17 * n);
        f.scr_seed = static_cast<uint16_t>(1 + (0x1234 * (n + 1)) % 0x7FFF);
        f.sts_segments = n % 3;
        // Long frames run at full rate, to keep the run short and to check for bubbles
        double ready = (c.len >= 330 || n % 3 == 0) ? 1.0 : 0.3 + 0.2 * (n % 4);
        b.run_frame(f, ready);
        n++;
      }
    }
  }

  // Response block at both ends of its range and in between, with and without the header
  std::printf("coding: response block\n");
  for (int i = 0; i < 24; i++) {
    Frame f = b.response_frame(i < 12 ? 40 : 300);
    const int head = f.auto_hdr ? 3 : 0;
    if (i % 4 == 0) f.resp_offset = head;
    if (i % 4 == 1) f.resp_offset = f.psdu_len - 14;
    b.run_frame(f, 0.5 + 0.1 * (i % 5));
  }

  std::printf("coding: random short frames\n");
  for (int i = 0; i < 40; i++) b.run_frame(b.random_frame(80), 0.4 + 0.15 * (i % 5));

  // Short symbols, so that the interruption lands in the payload as often as in the PHR
  std::printf("coding: abort in mid-frame\n");
  for (int i = 0; i < 16; i++) {
    Frame f = b.random_frame(200);
    f.sym_len = (i % 4 == 0) ? 1 : 2;
    b.interrupt_frame(f, b.random_frame(60), false);
  }

  std::printf("coding: reset in mid-frame\n");
  for (int i = 0; i < 16; i++) {
    Frame f = b.random_frame(200);
    f.sym_len = (i % 4 == 0) ? 1 : 2;
    b.interrupt_frame(f, b.random_frame(60), true);
  }

  std::printf("coding: done after %llu cycles\n", static_cast<unsigned long long>(b.cycle));
  al_coverage_dump(b.ctx.get(), "coding");
  b.finish();
  return 0;
}
