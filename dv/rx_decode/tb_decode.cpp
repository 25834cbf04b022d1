// Decode path chain testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_rx_decode.h"
#include "al_model.h"
#include "decode_ref.h"
#include "verilated.h"
#include "../common/pair_bench.h"
#include "../cov/coverage_dump.h"

using decode_ref::Expect;
using decode_ref::Noise;
using decode_ref::Pair;
using pair_bench::pack_pair;

namespace {

constexpr uint64_t kWatchdogCycles = 80000000;
constexpr int kPhrPairs = decode_ref::kPhrPairs;
constexpr int kMaxReports = 40;
constexpr int kDrainCycles = 40;
constexpr int kFrameSlack = 20000;

// The PHR must be decoded within 32 payload symbols at 128 chips (0.8 cycles a chip)
constexpr int kPhrDeadline = 32 * 128 * 4 / 5;

// Last pair to the payload event: a full FIFO (31 pairs ahead), the Viterbi decoder's 16 cycles, the RS decoder's
// 200 behind earlier blocks, and the deframer's FIFO read and three register stages
constexpr int kDoneLatencyLimit = 1 + 31 + 16 + 200 + 3;

// Pair spacing of the demodulator model
enum class Spacing { kRealistic, kMinimum, kBurst, kFast };

struct Traffic {
  Spacing spacing = Spacing::kFast;
  int start_gap = 0;
  int extra_pairs = 6;
  bool poke_start = false;
};

enum class Kill { kNone, kAbort, kReset };

// One frame as sent, with the receiver's configuration
struct Frame {
  std::string label;
  int cfg_sym_len = al::kSym128;
  int cfg_burst = al::kPrf62;
  int buffer = 0;
  uint32_t phr_sent = 0;
  std::vector<uint8_t> psdu;
  std::vector<uint8_t> phr_coded;
  std::vector<uint8_t> payload_coded;
  std::vector<Pair> pairs;
  bool recoverable = true;
  bool phr_only = false;
  int injected = -1;
  Expect expect;
};

struct PhrEvent {
  uint64_t cycle = 0;
  bool ok = false;
  int psdu_len = 0;
  int payload_bits = 0;
  int corrections = 0;
};

struct DoneEvent {
  uint64_t cycle = 0;
  bool crc_ok = false;
  bool block_fail = false;
  int corrections = 0;
  int bytes = 0;
  bool poll = false;
};

struct Write {
  uint64_t cycle = 0;
  int buffer = 0;
  int addr = 0;
  uint32_t data = 0;
};

struct Observed {
  std::vector<PhrEvent> phr;
  std::vector<DoneEvent> done;
  std::vector<Write> writes;
  uint64_t phr_last_pair = 0;
  uint64_t frame_last_pair = 0;
  bool frame_last_sent = false;
};

struct Bench : pair_bench::Core<Val_rx_decode> {
  std::mt19937 rng{0xdec0de07};
  int done_latency_max = 0;
  int phr_latency_max = 0;
  int corrections_seen = 0;
  int frames = 0;
  bool verbose = false;
  std::vector<uint8_t> txbuf = std::vector<uint8_t>(1024);

  // Poll filter of the current frame, held from its start until the next frame
  bool poll_enable = false;
  uint32_t poll_offset = 0;
  uint32_t poll_value = 0;
  uint32_t poll_mask = 0;
  int poll_matches = 0;
  int poll_misses = 0;
  int poll_last_fit = 0;
  int poll_past_fit = 0;

  // The bench's own draws take +decode_seed=N, fixed unless given, and +decode_verbose lists every frame
  Bench(int argc, char** argv) : Core(argc, argv, kWatchdogCycles, kMaxReports) {
    const char* seed = ctx->commandArgsPlusMatch("decode_seed=");
    if (seed && *seed) rng.seed(static_cast<uint32_t>(std::strtoul(seed + std::strlen("+decode_seed="), nullptr, 0)));
    const char* list = ctx->commandArgsPlusMatch("decode_verbose");
    verbose = list && *list;
  }

  // Inputs of a quiet cycle, junk on every payload
  void idle_inputs() {
    dut->i_rst_n = 1;
    dut->i_abort = 0;
    dut->i_start = 0;
    dut->i_sym_len = rng() & 3;
    dut->i_burst_mode = rng() & 1;
    dut->i_buffer = rng() & 1;
    dut->i_pair_valid = 0;
    dut->i_pair = rng() & 0x1FF;
    dut->i_poll_enable = poll_enable;
    dut->i_poll_offset = poll_offset;
    dut->i_poll_value = poll_value;
    dut->i_poll_mask = poll_mask;
  }

  // Draw a filter for the bytes about to be sent: inside the PSDU, at the FCS, or anywhere, mostly matching
  void choose_filter(const std::vector<uint8_t>& psdu) {
    int p = static_cast<int>(psdu.size());
    int kind = static_cast<int>(rng() % 4);
    int offset = static_cast<int>(rng() % 1024);
    if (kind <= 1 && p >= 6) {
      offset = static_cast<int>(rng() % static_cast<unsigned>(p - 5));
    } else if (kind == 2 && p >= 4) {
      offset = p - 6 + static_cast<int>(rng() % 3);
    }
    offset = std::clamp(offset, 0, 1023);
    uint32_t sent = rng();
    for (int k = 0; k < 4; k++) {
      if (offset + k < p) {
        sent = (sent & ~(0xFFu << (8 * k))) | (static_cast<uint32_t>(psdu[static_cast<size_t>(offset + k)]) << (8 * k));
      }
    }
    int shape = static_cast<int>(rng() % 8);
    poll_mask = shape == 0 ? 0 : (shape <= 2 ? 0xFFFFFFFFu : static_cast<uint32_t>(rng()));
    poll_value = sent ^ (static_cast<uint32_t>(rng()) & ~poll_mask);
    if (rng() % 3 == 0 && poll_mask != 0) {
      uint32_t bit = 0;
      while ((poll_mask & (1u << bit)) == 0) bit = rng() % 32;
      poll_value ^= 1u << bit;
    }
    poll_offset = static_cast<uint32_t>(offset);
    poll_enable = rng() % 8 != 0;
  }

  // The filter on the bytes the reference decoders recovered, FCS excluded
  bool expect_poll(const Expect& e) const {
    if (!poll_enable || static_cast<int>(poll_offset) + 4 > e.psdu_len - 2) return false;
    uint32_t bytes = 0;
    for (int k = 0; k < 4; k++) bytes |= static_cast<uint32_t>(e.bytes[poll_offset + static_cast<size_t>(k)]) << (8 * k);
    return ((bytes ^ poll_value) & poll_mask) == 0;
  }

  // Sample the outputs of the settled cycle
  void observe(Observed& o) {
    if (dut->o_phr_valid) {
      o.phr.push_back({cycle, dut->o_phr_ok != 0, static_cast<int>(dut->o_phr_psdu_len),
                       static_cast<int>(dut->o_phr_payload_bits), static_cast<int>(dut->o_phr_corrections)});
    }
    if (dut->o_done_valid) {
      o.done.push_back({cycle, dut->o_done_crc_ok != 0, dut->o_done_block_fail != 0,
                        static_cast<int>(dut->o_done_corrections), static_cast<int>(dut->o_done_bytes),
                        dut->o_done_poll != 0});
    }
    if (dut->o_wr_en) {
      o.writes.push_back({cycle, static_cast<int>(dut->o_wr_buffer), static_cast<int>(dut->o_wr_addr),
                          static_cast<uint32_t>(dut->o_wr_data)});
    }
  }

  void quiet_cycles(int count, Observed& o) {
    for (int i = 0; i < count; i++) {
      idle_inputs();
      settle();
      observe(o);
      edge();
    }
  }

  // Reset cycles, outputs quiet from the first
  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) {
      idle_inputs();
      dut->i_rst_n = 0;
      dut->i_start = rng() & 1;
      dut->i_pair_valid = rng() & 1;
      dut->i_abort = rng() & 1;
      settle();
      if (dut->o_phr_valid || dut->o_done_valid || dut->o_wr_en) fail("output active in reset");
      edge();
    }
    dut->i_rst_n = 1;
  }

  // Frame builders

  void fill_txbuf() {
    for (auto& b : txbuf) b = static_cast<uint8_t>(rng());
  }

  // Inverted windows hit the payload only, so the PHR stays decodable
  void encode_pairs(Frame& f, const Noise& noise) {
    Noise phr_noise = noise;
    phr_noise.flip_windows = 0;
    f.pairs = decode_ref::soften(al::conv_encode(f.phr_coded), phr_noise, rng);
    if (!f.payload_coded.empty()) {
      std::vector<Pair> payload = decode_ref::soften(al::conv_encode(f.payload_coded), noise, rng);
      f.pairs.insert(f.pairs.end(), payload.begin(), payload.end());
    }
  }

  // Frame of the transmitter's model for a descriptor
  Frame model_frame(int psdu_len, int sym_len, int burst, bool auto_hdr, const Noise& noise) {
    Frame f;
    al::Desc d;
    d.psdu_len = psdu_len;
    d.sym_len = sym_len;
    d.burst_mode = burst;
    d.auto_hdr = auto_hdr;
    d.tag_id = static_cast<uint16_t>(rng());
    d.sts_segments = static_cast<int>(rng() % 3);
    fill_txbuf();
    uint8_t seq = static_cast<uint8_t>(rng());
    f.cfg_sym_len = sym_len;
    f.cfg_burst = burst;
    f.buffer = static_cast<int>(rng() & 1);
    f.phr_sent = al::phr_bits(d);
    f.phr_coded = al::phr_symbols(d);
    // A one-byte PSDU is never sent by the transmitter, so its byte is drawn here
    if (psdu_len == 1) {
      f.psdu = {static_cast<uint8_t>(rng())};
    } else if (psdu_len > 0) {
      f.psdu = al::psdu_bytes(d, txbuf.data(), seq);
    }
    if (psdu_len > 0) f.payload_coded = al::payload_symbols(f.psdu);
    encode_pairs(f, noise);
    return f;
  }

  // Frame with any PHR word and PSDU bytes
  Frame custom_frame(uint32_t phr, const std::vector<uint8_t>& psdu, int cfg_sym_len, int cfg_burst,
                     const Noise& noise) {
    Frame f;
    f.cfg_sym_len = cfg_sym_len;
    f.cfg_burst = cfg_burst;
    f.buffer = static_cast<int>(rng() & 1);
    f.phr_sent = phr;
    f.phr_coded = decode_ref::phr_codeword(phr);
    f.psdu = psdu;
    if (!psdu.empty()) f.payload_coded = al::payload_symbols(psdu);
    encode_pairs(f, noise);
    return f;
  }

  // Symbol errors at chosen places of one RS block of the coded stream
  int corrupt_block(std::vector<uint8_t>& coded, size_t first, int n, int errors) {
    std::vector<int> places(static_cast<size_t>(n));
    for (int i = 0; i < n; i++) places[static_cast<size_t>(i)] = i;
    std::shuffle(places.begin(), places.end(), rng);
    for (int i = 0; i < errors; i++) {
      coded[first + static_cast<size_t>(places[static_cast<size_t>(i)])] ^= static_cast<uint8_t>(1 + rng() % 63);
    }
    return errors;
  }

  // Offsets of every pair from the start cycle
  std::vector<uint64_t> schedule(const Frame& f, const Traffic& t, size_t count) {
    std::vector<uint64_t> at;
    uint64_t now = static_cast<uint64_t>(t.start_gap);
    uint64_t chips = 0;
    int burst_left = 0;
    uint64_t burst_start = now;
    int payload_chips = (f.cfg_sym_len == al::kSym512) ? 512 : 128;
    for (size_t n = 0; n < count; n++) {
      switch (t.spacing) {
        case Spacing::kRealistic:
          now = static_cast<uint64_t>(t.start_gap) + chips * 4 / 5;
          chips += (n < static_cast<size_t>(kPhrPairs)) ? 512 : static_cast<uint64_t>(payload_chips);
          break;
        case Spacing::kMinimum:
          if (n > 0) now += 100;
          break;
        case Spacing::kBurst:
          if (burst_left == 0) {
            int size = 1 + static_cast<int>(rng() % 32);
            if (n > 0) now = burst_start + 100 * static_cast<uint64_t>(size);
            burst_start = now;
            burst_left = size;
          } else {
            now += 1;
          }
          burst_left--;
          break;
        case Spacing::kFast:
          if (n > 0) now += 4 + rng() % 5;
          break;
      }
      at.push_back(now);
    }
    return at;
  }

  // Pairs the demodulator sends: the frame's, then junk as it runs on
  size_t prepare(Frame& f, const Traffic& t) {
    f.expect = decode_ref::predict_phr(f.pairs, f.cfg_sym_len, f.cfg_burst);
    size_t frame_pairs = static_cast<size_t>(kPhrPairs + (f.phr_only ? 0 : f.expect.payload_bits));
    size_t count = frame_pairs + static_cast<size_t>(t.extra_pairs);
    std::uniform_int_distribution<int> soft(-8, 7);
    f.pairs.resize(std::min(f.pairs.size(), count));
    while (f.pairs.size() < count) f.pairs.push_back({soft(rng), soft(rng)});
    if (!f.phr_only || f.expect.psdu_len == 0) decode_ref::predict_payload(f.pairs, f.expect);
    return count;
  }

  // The scenario holds what it claims, by the reference decoders
  void check_scenario(const Frame& f) {
    const Expect& e = f.expect;
    if (f.recoverable) {
      check(e.phr == f.phr_sent && !e.phr_fail, f.label + ": reference recovers the PHR as sent");
      if (e.done && !f.phr_only) {
        check(e.bytes == f.psdu, f.label + ": reference recovers the PSDU as sent");
      }
    }
    if (f.injected >= 0) {
      check(e.corrections == f.injected, f.label + ": reference corrections equal the injected errors (" +
                                             std::to_string(e.corrections) + " against " +
                                             std::to_string(f.injected) + ")");
    }
  }

  // Events and writes against the expected outcome; a killed frame checks what came before the kill
  void check_outcome(const Frame& f, const Observed& o, bool complete) {
    const Expect& e = f.expect;
    const std::string& l = f.label;

    // PHR event
    if (complete) check(o.phr.size() == 1, l + ": one PHR event, got " + std::to_string(o.phr.size()));
    if (o.phr.size() > 1) fail(l + ": more than one PHR event");
    if (!o.phr.empty()) {
      const PhrEvent& p = o.phr.front();
      check(p.ok == e.phr_ok, l + ": PHR ok " + std::to_string(p.ok) + " expected " + std::to_string(e.phr_ok));
      check(p.psdu_len == e.psdu_len,
            l + ": PHR length " + std::to_string(p.psdu_len) + " expected " + std::to_string(e.psdu_len));
      check(p.payload_bits == e.payload_bits, l + ": payload bits " + std::to_string(p.payload_bits) +
                                                  " expected " + std::to_string(e.payload_bits));
      check(p.corrections == e.phr_corrections, l + ": PHR corrections " + std::to_string(p.corrections) +
                                                    " expected " + std::to_string(e.phr_corrections));
      if (o.phr_last_pair > 0) {
        int latency = static_cast<int>(p.cycle - o.phr_last_pair);
        phr_latency_max = std::max(phr_latency_max, latency);
        check(latency <= kPhrDeadline, l + ": PHR decoded in " + std::to_string(latency) + " cycles");
      }
    }

    // Payload event
    size_t want_done = (complete && e.done) ? 1 : 0;
    if (complete) {
      check(o.done.size() == want_done, l + ": payload events " + std::to_string(o.done.size()) + " expected " +
                                            std::to_string(want_done));
    } else if (!e.done) {
      check(o.done.empty(), l + ": no payload event");
    }
    if (o.done.size() > 1) fail(l + ": more than one payload event");
    if (!o.done.empty() && e.done) {
      const DoneEvent& d = o.done.front();
      check(d.crc_ok == e.crc_ok, l + ": CRC ok " + std::to_string(d.crc_ok) + " expected " + std::to_string(e.crc_ok));
      check(d.block_fail == e.block_fail, l + ": block fail " + std::to_string(d.block_fail) + " expected " +
                                              std::to_string(e.block_fail));
      check(d.corrections == e.corrections, l + ": corrections " + std::to_string(d.corrections) + " expected " +
                                                std::to_string(e.corrections));
      check(d.bytes == e.psdu_len, l + ": byte count " + std::to_string(d.bytes));
      bool want_poll = expect_poll(e);
      check(d.poll == want_poll, l + ": poll filter " + std::to_string(d.poll) + " expected " +
                                     std::to_string(want_poll) + " at offset " + std::to_string(poll_offset));
      want_poll ? poll_matches++ : poll_misses++;
      if (poll_enable && static_cast<int>(poll_offset) + 6 == e.psdu_len) poll_last_fit++;
      if (poll_enable && static_cast<int>(poll_offset) + 6 > e.psdu_len && static_cast<int>(poll_offset) + 4 <= e.psdu_len)
        poll_past_fit++;
      check(!o.phr.empty() && o.phr.front().cycle < d.cycle, l + ": payload event after the PHR event");
      if (e.psdu_len > 0) {
        check(!o.writes.empty() && o.writes.back().cycle < d.cycle, l + ": payload event after the last write");
      }
      if (o.frame_last_sent) {
        int latency = static_cast<int>(d.cycle - o.frame_last_pair);
        done_latency_max = std::max(done_latency_max, latency);
        check(latency <= kDoneLatencyLimit, l + ": payload event " + std::to_string(latency) +
                                                " cycles after the last pair");
      }
      corrections_seen += d.corrections;
    }

    // Buffer words in order, a prefix when the frame was cut
    std::vector<uint32_t> words = decode_ref::buffer_words(e.bytes);
    size_t written = o.writes.size();
    if (complete) {
      check(written == (e.done ? words.size() : 0), l + ": " + std::to_string(written) + " words written, " +
                                                       std::to_string(e.done ? words.size() : 0) + " expected");
    }
    bool in_order = written <= (e.done ? words.size() : 0);
    for (size_t i = 0; in_order && i < written; i++) {
      const Write& w = o.writes[i];
      in_order = w.buffer == f.buffer && w.addr == static_cast<int>(i) && w.data == words[i];
      if (!in_order) {
        char text[160];
        std::snprintf(text, sizeof text,
                      ": write %zu buffer %d addr %d data %08x, expected buffer %d addr %zu data %08x", i, w.buffer,
                      w.addr, w.data, f.buffer, i, i < words.size() ? words[i] : 0u);
        fail(l + text);
      }
    }
    if (in_order) passed++;
  }

  // Run one frame from its start cycle; the start may already be driven in this cycle by the caller
  Observed run_frame(Frame& f, const Traffic& t, Kill kill = Kill::kNone, int64_t kill_at = -1,
                     int reset_cycles = 1) {
    Observed o;
    choose_filter(f.psdu);
    size_t count = prepare(f, t);
    check_scenario(f);
    std::vector<uint64_t> at = schedule(f, t, count);
    size_t frame_pairs = static_cast<size_t>(kPhrPairs + f.expect.payload_bits);
    uint64_t start = cycle;
    uint64_t limit = at.back() + kFrameSlack;
    size_t next = 0;
    bool killed = false;
    uint64_t kill_cycle = 0;
    uint64_t after_kill_limit = 0;
    frames++;
    if (verbose) std::printf("frame %s at cycle %llu\n", f.label.c_str(), static_cast<unsigned long long>(cycle));

    while (true) {
      uint64_t rel = cycle - start;
      bool idle_before = dut->o_idle != 0;
      idle_inputs();

      // Frame start, and starts in mid-frame that must be ignored
      if (rel == 0) {
        dut->i_start = 1;
        dut->i_sym_len = static_cast<unsigned>(f.cfg_sym_len);
        dut->i_burst_mode = static_cast<unsigned>(f.cfg_burst);
        dut->i_buffer = static_cast<unsigned>(f.buffer);
      } else if (t.poke_start && !idle_before && !killed && rng() % 300 == 0) {
        dut->i_start = 1;
      }

      // Next pair, with a random last mark that must be ignored
      if (next < count && at[next] == rel) {
        dut->i_pair_valid = 1;
        dut->i_pair = pack_pair(f.pairs[next], rng() % 8 == 0);
        if (next == static_cast<size_t>(kPhrPairs - 1) && !killed) o.phr_last_pair = cycle;
        if (next + 1 == frame_pairs && !killed) {
          o.frame_last_pair = cycle;
          o.frame_last_sent = true;
        }
        next++;
      }

      // Abort or reset
      if (!killed && kill != Kill::kNone && static_cast<int64_t>(rel) == kill_at) {
        killed = true;
        kill_cycle = cycle;
        after_kill_limit = cycle + 200;
        if (kill == Kill::kReset) {
          reset(reset_cycles);
          check_outcome(f, o, false);
          return o;
        }
        dut->i_abort = 1;
      }

      settle();
      if (killed && cycle > kill_cycle) {
        check(dut->o_idle != 0, f.label + ": idle after abort");
        if (dut->o_phr_valid || dut->o_done_valid || dut->o_wr_en) fail(f.label + ": output after abort");
      } else {
        observe(o);
      }
      edge();

      // End of the frame
      if (killed) {
        if (cycle >= after_kill_limit || (next >= count && cycle > kill_cycle + 40)) break;
        continue;
      }
      bool events_done = !o.phr.empty() && (!f.expect.done || !o.done.empty());
      if (next >= count && events_done && dut->o_idle) break;
      if (cycle - start > limit) {
        fail(f.label + ": frame did not end");
        break;
      }
    }

    // Nothing more may follow
    Observed tail;
    quiet_cycles(kDrainCycles, tail);
    check(tail.phr.empty() && tail.done.empty() && tail.writes.empty(), f.label + ": quiet after the frame");
    check_outcome(f, o, !killed);
    return o;
  }
};

const char* sym_name(int sym_len) { return sym_len == al::kSym512 ? "512" : "128"; }

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Bench b(argc, argv);
  Noise clean;
  Noise saturated;
  saturated.minus8 = true;

  std::printf("decode: reset (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  b.reset(4);

  // Clean frames of every PSDU length class in both rates and burst modes
  std::printf("decode: clean frames (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  const int lengths[] = {0, 2, 3, 5, 42, 43, 100, 1023};
  for (int sym : {al::kSym512, al::kSym128}) {
    for (int burst : {al::kPrf62, al::kPrf124}) {
      for (int p : lengths) {
        Frame f = b.model_frame(p, sym, burst, p >= 5 && (b.rng() & 1), (p % 2) ? saturated : clean);
        f.label = std::string("clean P=") + std::to_string(p) + " L=" + sym_name(sym) + " burst=" +
                  std::to_string(burst);
        Traffic t;
        t.start_gap = static_cast<int>(b.rng() % 3);
        b.run_frame(f, t);
      }
    }
  }

  // One-byte PSDU, which has no room for an FCS
  std::printf("decode: one-byte PSDU (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int sym : {al::kSym512, al::kSym128}) {
    for (int value : {0x00, 0xA5}) {
      std::vector<uint8_t> psdu{static_cast<uint8_t>(value)};
      Frame f = b.custom_frame(decode_ref::phr_word(1, sym, 0, 0, 0, 0), psdu, sym, al::kPrf62, clean);
      f.label = std::string("P=1 byte ") + std::to_string(value) + " L=" + sym_name(sym);
      Traffic t;
      b.run_frame(f, t);
    }
  }

  // Realistic spacing, both symbol lengths
  std::printf("decode: realistic spacing (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  {
    Frame f = b.model_frame(1023, al::kSym128, al::kPrf124, true, clean);
    f.label = "realistic P=1023 L=128";
    Traffic t;
    t.spacing = Spacing::kRealistic;
    b.run_frame(f, t);
    Frame g = b.model_frame(120, al::kSym512, al::kPrf62, false, clean);
    g.label = "realistic P=120 L=512";
    b.run_frame(g, t);
    Frame h = b.model_frame(0, al::kSym512, al::kPrf62, false, clean);
    h.label = "realistic P=0 L=512";
    t.extra_pairs = 40;
    b.run_frame(h, t);
  }

  // Minimum spacing and bursts, random lengths weighted short
  std::printf("decode: minimum spacing and bursts (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 16; i++) {
    int p = (i % 8 == 7) ? 200 + static_cast<int>(b.rng() % 200) : 2 + static_cast<int>(b.rng() % 120);
    int sym = (i & 1) ? al::kSym512 : al::kSym128;
    Frame f = b.model_frame(p, sym, static_cast<int>(b.rng() & 1), (b.rng() & 1) && p >= 5, clean);
    Traffic t;
    t.spacing = (i < 6) ? Spacing::kMinimum : Spacing::kBurst;
    t.poke_start = (i % 3 == 0);
    t.extra_pairs = static_cast<int>(b.rng() % 40);
    f.label = std::string(i < 6 ? "minimum" : "bursts") + " P=" + std::to_string(p) + " #" + std::to_string(i);
    b.run_frame(f, t);
  }

  // Noise, erasures and flipped values that the Viterbi decoder corrects
  std::printf("decode: noisy frames (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 16; i++) {
    Noise noise;
    noise.amplitude = 5.0;
    noise.sigma = 1.0 + 0.1 * (i % 6);
    noise.erase = 0.03;
    noise.flip = 0.004;
    noise.minus8 = (i & 1) != 0;
    int p = (i == 15) ? 1023 : (i % 8 == 0) ? 2 + static_cast<int>(b.rng() % 60) : 2 + static_cast<int>(b.rng() % 300);
    Frame f = b.model_frame(p, (i & 2) ? al::kSym512 : al::kSym128, static_cast<int>(b.rng() & 1), false, noise);
    f.label = "noisy P=" + std::to_string(p) + " #" + std::to_string(i);
    Traffic t;
    t.spacing = (i % 8 == 0) ? Spacing::kBurst : Spacing::kFast;
    b.run_frame(f, t);
  }

  // Inverted windows that the Viterbi decoder gets wrong, corrected by the RS decoder
  std::printf("decode: Viterbi errors corrected by RS (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  int rs_fixed_before = b.corrections_seen;
  for (int i = 0; i < 12; i++) {
    Noise noise;
    noise.flip_windows = 2 + i % 4;
    noise.window_len = 8 + i % 5;

    // Draw until the reference decoders need the RS code and still recover the PSDU
    Frame f;
    int p = 0;
    for (int tries = 0; tries < 20; tries++) {
      p = 40 + static_cast<int>(b.rng() % 300);
      f = b.model_frame(p, al::kSym128, al::kPrf62, false, noise);
      Expect probe = decode_ref::predict_phr(f.pairs, f.cfg_sym_len, f.cfg_burst);
      decode_ref::predict_payload(f.pairs, probe);
      if (probe.corrections > 0 && probe.bytes == f.psdu) break;
    }
    f.label = "viterbi errors P=" + std::to_string(p) + " #" + std::to_string(i);
    Traffic t;
    b.run_frame(f, t);
  }
  b.check(b.corrections_seen > rs_fixed_before, "inverted windows needed RS corrections");
  std::printf("decode: %d RS corrections after Viterbi errors\n", b.corrections_seen - rs_fixed_before);

  // Symbol errors injected into the coded stream, up to 4 a block, in the PHR too
  std::printf("decode: injected symbol errors (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 16; i++) {
    int p = (i == 0) ? 42 : (i == 1) ? 1023 : 2 + static_cast<int>(b.rng() % 500);
    al::Desc d;
    d.psdu_len = p;
    d.sym_len = (i & 1) ? al::kSym512 : al::kSym128;
    d.burst_mode = static_cast<int>(b.rng() & 1);
    b.fill_txbuf();
    std::vector<uint8_t> psdu = al::psdu_bytes(d, b.txbuf.data(), 0);
    Frame f = b.custom_frame(al::phr_bits(d), {}, d.sym_len, d.burst_mode, clean);
    f.psdu = psdu;
    f.payload_coded = al::payload_symbols(psdu);
    int injected = b.corrupt_block(f.phr_coded, 0, 12, static_cast<int>(b.rng() % 5));
    int left = decode_ref::data_symbols(p);
    size_t first = 0;
    while (left > 0) {
      int k = std::min(left, 55);
      injected += b.corrupt_block(f.payload_coded, first, k + 8, static_cast<int>(b.rng() % 5));
      first += static_cast<size_t>(k + 8);
      left -= k;
    }
    b.encode_pairs(f, clean);
    f.injected = injected;
    f.label = "injected " + std::to_string(injected) + " P=" + std::to_string(p);
    Traffic t;
    t.spacing = (i % 4 == 0) ? Spacing::kBurst : Spacing::kFast;
    b.run_frame(f, t);
  }

  // A block beyond the code's reach ends with a CRC error, the bytes kept
  std::printf("decode: uncorrectable blocks (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 8; i++) {
    int p = (i < 2) ? 42 : 60 + static_cast<int>(b.rng() % 200);
    Frame f = b.model_frame(p, al::kSym128, al::kPrf62, false, clean);
    int blocks = (decode_ref::data_symbols(p) + 54) / 55;
    int victim = (i == 1) ? blocks - 1 : static_cast<int>(b.rng() % static_cast<unsigned>(blocks));
    int data_left = decode_ref::data_symbols(p);
    size_t first = 0;
    for (int blk = 0; blk < victim; blk++) {
      first += static_cast<size_t>(std::min(data_left, 55) + 8);
      data_left -= std::min(data_left, 55);
    }
    int n = std::min(data_left, 55) + 8;
    b.corrupt_block(f.payload_coded, first, n, std::min(n, 5 + static_cast<int>(b.rng() % 4)));
    b.encode_pairs(f, clean);
    f.recoverable = false;
    f.label = "uncorrectable block " + std::to_string(victim) + " P=" + std::to_string(p);
    Traffic t;
    b.run_frame(f, t);
    b.check(!f.expect.crc_ok, f.label + ": scenario gives a CRC error");
  }

  // A failed block whose data symbols are intact still gives a CRC error
  std::printf("decode: failed block with intact data (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 3; i++) {
    int p = 42 + 37 * i;
    int k = std::min(decode_ref::data_symbols(p), 55);

    // Draw error values until the reference decoder fails the block rather than finding another codeword
    Frame f;
    for (int tries = 0; tries < 20; tries++) {
      f = b.model_frame(p, al::kSym512, al::kPrf124, false, clean);
      for (int s = 0; s < 5 + i; s++) {
        f.payload_coded[static_cast<size_t>(k + s)] ^= static_cast<uint8_t>(1 + b.rng() % 63);
      }
      std::vector<uint8_t> word(f.payload_coded.begin(), f.payload_coded.begin() + k + 8);
      if (rs_ref::decode(word, k).fail) break;
    }
    b.encode_pairs(f, clean);
    f.recoverable = false;
    f.label = "parity-only failure P=" + std::to_string(p);
    Traffic t;
    b.run_frame(f, t);
    b.check(f.expect.block_fail && f.expect.bytes == f.psdu, f.label + ": scenario fails a block, data intact");
  }

  // Wrong FCS and a changed body byte
  std::printf("decode: wrong FCS (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 6; i++) {
    int p = (i == 0) ? 2 : 3 + static_cast<int>(b.rng() % 200);
    al::Desc d;
    d.psdu_len = p;
    b.fill_txbuf();
    std::vector<uint8_t> psdu = al::psdu_bytes(d, b.txbuf.data(), 0);
    size_t victim = (i % 2 == 0) ? psdu.size() - 1 - (b.rng() & 1) : b.rng() % (psdu.size() - 2);
    psdu[victim] ^= static_cast<uint8_t>(1u << (b.rng() % 8));
    Frame f = b.custom_frame(al::phr_bits(d), psdu, d.sym_len, d.burst_mode, clean);
    f.label = "wrong FCS P=" + std::to_string(p) + " byte " + std::to_string(victim);
    Traffic t;
    b.run_frame(f, t);
    b.check(!f.expect.crc_ok && !f.expect.block_fail, f.label + ": scenario gives a CRC error alone");
  }

  // Each checked PHR field, and the segment code that is not checked
  std::printf("decode: PHR checks (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  struct PhrCase {
    const char* name;
    int rate;
    int burst;
    int sts;
    int segments;
    int zero;
    int cfg_sym;
    int cfg_burst;
    bool ok;
  };
  std::vector<PhrCase> phr_cases = {
      {"rate 128 for 512", 1, 0, 0, 0, 0, 0, 0, false},
      {"rate 512 for 128", 0, 1, 0, 0, 0, 1, 1, false},
      {"rate 32", 2, 0, 0, 0, 0, 0, 0, false},
      {"rate 3", 3, 0, 0, 0, 0, 1, 0, false},
      {"configured 32", 2, 0, 0, 0, 0, 2, 0, false},
      {"configured 3", 3, 0, 0, 0, 0, 3, 0, false},
      {"burst 124.8 for 62.4", 0, 1, 0, 0, 0, 0, 0, false},
      {"burst 62.4 for 124.8", 1, 0, 0, 0, 0, 1, 1, false},
      {"STS before PHR", 1, 0, 1, 0, 0, 1, 0, false},
      {"STS after payload", 0, 0, 2, 1, 0, 0, 0, false},
      {"STS mode 3", 1, 1, 3, 0, 0, 1, 1, false},
      {"segment code 1", 1, 0, 0, 1, 0, 1, 0, true},
      {"segment code 3", 0, 1, 0, 3, 0, 0, 1, true},
  };
  for (int bit = 0; bit < 7; bit++) {
    phr_cases.push_back({"reserved bit", 1, 0, 0, 0, 1 << bit, 1, 0, false});
  }
  for (size_t i = 0; i < phr_cases.size(); i++) {
    const PhrCase& c = phr_cases[i];
    int p = (i % 3 == 0) ? 0 : 10 + static_cast<int>(b.rng() % 50);
    std::vector<uint8_t> psdu;
    if (p > 0) {
      al::Desc d;
      d.psdu_len = p;
      b.fill_txbuf();
      psdu = al::psdu_bytes(d, b.txbuf.data(), 0);
    }
    uint32_t word = decode_ref::phr_word(p, c.rate, c.burst, c.sts, c.segments, c.zero);
    Frame f = b.custom_frame(word, c.ok ? psdu : std::vector<uint8_t>{}, c.cfg_sym, c.cfg_burst, clean);
    if (!c.ok) f.payload_coded = p > 0 ? al::payload_symbols(psdu) : std::vector<uint8_t>{};
    if (!c.ok && p > 0) b.encode_pairs(f, clean);
    f.psdu = psdu;
    f.label = std::string("PHR ") + c.name + " " + std::to_string(i) + " P=" + std::to_string(p);
    Traffic t;
    t.extra_pairs = 30;
    t.spacing = (i % 2) ? Spacing::kMinimum : Spacing::kFast;
    b.run_frame(f, t);
    b.check(f.expect.phr_ok == c.ok, f.label + ": scenario gives the intended PHR outcome");
  }

  // PHR beyond the RS code's reach
  std::printf("decode: PHR RS failures (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  int phr_fail_count = 0;
  for (int i = 0; i < 40 && phr_fail_count < 8; i++) {
    Frame f = b.model_frame(10 + static_cast<int>(b.rng() % 100), al::kSym128, al::kPrf62, false, clean);
    b.corrupt_block(f.phr_coded, 0, 12, 5 + static_cast<int>(b.rng() % 4));
    b.encode_pairs(f, clean);
    Expect probe = decode_ref::predict_phr(f.pairs, f.cfg_sym_len, f.cfg_burst);
    if (!probe.phr_fail) continue;
    phr_fail_count++;
    f.recoverable = false;
    f.label = "PHR RS failure #" + std::to_string(i);
    Traffic t;
    t.extra_pairs = 25;
    b.run_frame(f, t);
    b.check(!f.expect.phr_ok, f.label + ": scenario gives a PHR error");
  }
  b.check(phr_fail_count == 8, "eight PHR RS failures drawn");

  // Every PSDU length through the PHR, cut by an abort once the PHR event is out
  std::printf("decode: PHR of every PSDU length (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int p = 0; p <= 1023; p++) {
    Frame f = b.model_frame(p, (p & 1) ? al::kSym512 : al::kSym128, (p >> 1) & 1, false, clean);
    f.label = "PHR sweep P=" + std::to_string(p);
    f.phr_only = true;
    int model_bits = p > 0 ? 6 * static_cast<int>(f.payload_coded.size()) + 6 : 0;
    b.check(model_bits == decode_ref::payload_bits(p), f.label + ": model and frame format agree on 6S+6");
    Traffic t;
    t.spacing = Spacing::kFast;
    t.extra_pairs = 0;
    // The PHR event comes well within 100 cycles of the last PHR pair, sent by cycle 78 * 8
    int64_t kill_at = (p > 0) ? 78 * 8 + 100 : -1;
    Observed o = b.run_frame(f, t, p > 0 ? Kill::kAbort : Kill::kNone, kill_at);
    b.check(o.phr.size() == 1, f.label + ": PHR event before the abort");
  }

  // Abort at every stage
  std::printf("decode: abort (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 24; i++) {
    int p = 20 + static_cast<int>(b.rng() % 200);
    Frame f = b.model_frame(p, al::kSym128, al::kPrf62, false, clean);
    Traffic t;
    t.spacing = Spacing::kFast;
    size_t count = b.prepare(f, t);
    std::vector<uint64_t> at = b.schedule(f, t, count);
    int64_t kill_at = 0;
    const char* stage = "";
    switch (i % 6) {
      case 0:
        kill_at = static_cast<int64_t>(at[b.rng() % 78]);
        stage = "mid-PHR";
        break;
      case 1:
        kill_at = static_cast<int64_t>(at[77] + 1 + b.rng() % 60);
        stage = "PHR decode";
        break;
      case 2:
        kill_at = static_cast<int64_t>(at[78 + b.rng() % static_cast<unsigned>(f.expect.payload_bits)]);
        stage = "mid-payload";
        break;
      case 3:
        kill_at = static_cast<int64_t>(at[count - 1 - static_cast<size_t>(t.extra_pairs)] + 1 + b.rng() % 150);
        stage = "drain";
        break;
      case 4:
        kill_at = 0;
        stage = "start cycle";
        break;
      default:
        kill_at = static_cast<int64_t>(b.rng() % (at.back() + 300));
        stage = "random";
        break;
    }
    f.label = std::string("abort ") + stage + " P=" + std::to_string(p) + " at " + std::to_string(kill_at);
    b.run_frame(f, t, Kill::kAbort, kill_at);

    // The next frame decodes in full
    Frame g = b.model_frame(2 + static_cast<int>(b.rng() % 100), al::kSym512, al::kPrf124, false, clean);
    g.label = "after abort #" + std::to_string(i);
    b.run_frame(g, Traffic{});
  }

  // Aborts that meet an event
  std::printf("decode: abort on an event (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 4; i++) {
    Frame probe_frame = b.model_frame(30 + i, al::kSym128, al::kPrf62, false, clean);
    Frame copy = probe_frame;
    probe_frame.label = "event timing probe";
    Traffic t;
    t.spacing = Spacing::kMinimum;
    uint64_t start = b.cycle;
    Observed o = b.run_frame(probe_frame, t);
    if (o.phr.empty() || o.done.empty()) {
      b.fail("event timing probe saw no events");
      continue;
    }
    int64_t at = static_cast<int64_t>((i < 2 ? o.phr.front().cycle : o.done.front().cycle) - start);
    copy.label = std::string("abort on the ") + (i < 2 ? "PHR" : "payload") + " event";
    Observed cut = b.run_frame(copy, t, Kill::kAbort, at);
    b.check(i < 2 ? cut.phr.empty() : cut.done.empty(), copy.label + ": event void in the abort cycle");
  }

  // Reset in mid-traffic, a pair in the first cycle after it, with or without a start
  std::printf("decode: reset under traffic (cycle %llu)\n", static_cast<unsigned long long>(b.cycle));
  for (int i = 0; i < 16; i++) {
    int p = 2 + static_cast<int>(b.rng() % 200);
    Frame f = b.model_frame(p, al::kSym512, al::kPrf62, false, clean);
    Traffic t;
    t.spacing = (i & 2) ? Spacing::kBurst : Spacing::kFast;
    size_t count = b.prepare(f, t);
    std::vector<uint64_t> at = b.schedule(f, t, count);
    int64_t kill_at = static_cast<int64_t>(b.rng() % (at.back() + 200));
    f.label = "reset at " + std::to_string(kill_at) + " P=" + std::to_string(p);
    b.run_frame(f, t, Kill::kReset, kill_at, 1 + static_cast<int>(b.rng() % 3));

    Frame g = b.model_frame(2 + static_cast<int>(b.rng() % 100), al::kSym128, al::kPrf124, false, clean);
    g.label = "after reset #" + std::to_string(i);
    if (i % 2 == 0) {
      b.run_frame(g, Traffic{});
    } else {
      b.idle_inputs();
      b.dut->i_pair_valid = 1;
      b.settle();
      Observed none;
      b.observe(none);
      b.check(b.dut->o_idle && none.phr.empty() && none.writes.empty(), "idle in the first cycle after reset");
      b.edge();
      Traffic next;
      next.start_gap = 0;
      b.run_frame(g, next);
    }
  }

  std::printf("decode: %d frames, %llu cycles, PHR decoded within %d cycles, payload event within %d cycles of the "
              "last pair\n",
              b.frames, static_cast<unsigned long long>(b.cycle), b.phr_latency_max, b.done_latency_max);
  std::printf("decode: poll filter matched %d frames and missed %d, %d with the bytes just before the FCS, %d with "
              "them reaching into it\n",
              b.poll_matches, b.poll_misses, b.poll_last_fit, b.poll_past_fit);
  b.check(b.poll_matches > 0 && b.poll_misses > 0 && b.poll_last_fit > 0 && b.poll_past_fit > 0,
          "poll filter reached a match, a miss and both ends of the range");
  al_coverage_dump(b.ctx.get(), "rx-decode");
  b.finish();
  return 0;
}
