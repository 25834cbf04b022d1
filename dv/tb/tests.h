// Top-level test lists

#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

struct Test {
  std::string name;
  std::function<void(Bench&)> run;
  std::string review;
};

struct RandomResult {
  int frames = 0;
  int failed_frames = 0;
};

std::vector<Test> directed_tests(const std::string& build);
std::vector<Test> mode_tests(const std::string& build);
std::vector<Test> meet_tests(const std::string& build);
std::vector<Test> register_tests(const std::string& build);
std::vector<Test> response_tests(const std::string& build);
std::vector<Test> bus_tests(const std::string& build);

// Directed and test-mode cases in one list
inline std::vector<Test> all_tests(const std::string& build) {
  std::vector<Test> tests = directed_tests(build);
  for (auto& t : mode_tests(build)) tests.push_back(std::move(t));
  for (auto& t : meet_tests(build)) tests.push_back(std::move(t));
  for (auto& t : register_tests(build)) tests.push_back(std::move(t));
  for (auto& t : response_tests(build)) tests.push_back(std::move(t));
  for (auto& t : bus_tests(build)) tests.push_back(std::move(t));
  return tests;
}
RandomResult random_schedules(Bench& bench, int frames);

// Helpers shared by the directed and test-mode cases
namespace tb {

constexpr uint64_t kMask = al::kTimeMask;
constexpr uint64_t kTwoMicroseconds = 63898;  // 2 us in time units, rounded up

inline al::Desc base_desc() {
  al::Desc d;
  d.timing = al::kAtTime;
  d.sym_len = al::kSym32;
  d.burst_mode = al::kPrf62;
  d.preamble_len = 16;
  d.code_index = 3;
  d.sfd = 0x5A;
  d.psdu_len = 12;
  d.buffer = 0;
  d.auto_hdr = false;
  d.tag_id = 0xBEEF;
  d.shape = 0;
  d.gain = 40;
  d.scr_seed = 0x1ACE;
  d.lead = {8, 4, 20};
  d.lag = {4, 2, 10};
  return d;
}

// Chips of the whole frame, STS included
inline uint64_t frame_chip_count(const al::Desc& d) {
  auto s = al::section_chips(d);
  return s[0] + s[1] + s[2] + s[3] + al::sts_chip_count(d);
}

// Index of the first STS chip (the leading gap)
inline uint64_t sts_first_chip(const al::Desc& d) {
  auto s = al::section_chips(d);
  return d.sts_mode == al::kStsBeforePhr ? s[0] + s[1] : s[0] + s[1] + s[2] + s[3];
}

// STS mode, segment code, and a key and IV drawn from a seed
inline void set_sts(al::Desc& d, int mode, int segments, uint32_t seed) {
  d.sts_mode = mode;
  d.sts_segments = segments;
  uint32_t x = seed * 0x9E3779B9u + 1;
  for (auto& word : d.sts_key) {
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    word = x;
  }
  for (auto& word : d.sts_iv) {
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    word = x;
  }
}

inline int max_lead(const al::Desc& d) { return std::max({d.lead[0], d.lead[1], d.lead[2]}); }

inline void set_first(al::Desc& d, uint64_t t_first) {
  d.sched_time = (t_first + al::frame_span_units(d) - d.antd) & kMask;
}

inline uint64_t first_of(const al::Desc& d) { return al::t_first_from_t_r(d, al::t_r_at_time(d)); }

// Last pulse of a pushed at-time frame, from the model
struct LastPulse {
  size_t chips;         // chips in the frame
  size_t zeros_after;   // zero chips after the last pulse
  uint64_t time;        // time of the last pulse
};

inline LastPulse last_pulse(Bench& b, int id, int seq) {
  std::vector<int8_t> chips = al::frame_chips(b.frame(id).d, b.frame(id).txbuf.data(), static_cast<uint8_t>(seq));
  size_t last = chips.size();
  while (last > 0 && chips[last - 1] == 0) last--;
  return {chips.size(), chips.size() - last, first_of(b.frame(id).d) + 64 * (last - 1)};
}

// Push an at-time frame on an idle transmitter, distance units after its decision time
inline int push_exact(Bench& b, al::Desc d, int64_t distance) {
  if (!b.bench_idle()) b.fail("exact push on a busy transmitter");
  b.stage(d);
  uint64_t data_cycle = b.cycle() + 5;
  uint64_t c_dec = data_cycle + kArmLatency + kDecideLatency;
  uint64_t t_first = (b.time_at(c_dec) + static_cast<uint64_t>(distance)) & kMask;
  set_first(d, t_first);
  b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
  b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
  int id = b.push_staged(d);
  if (id >= 0 && b.frame(id).push_cycle != data_cycle)
    b.fail("DESC_PUSH data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(b.frame(id).push_cycle),
           static_cast<unsigned long long>(data_cycle));
  return id;
}

// Distance for an exact lane, phase and number of whole cycles past the lead
inline int64_t distance_for(const al::Desc& d, int extra_cycles, int lane, int phase) {
  return static_cast<int64_t>(al::kLeadFixed + max_lead(d) + extra_cycles) * 80 + 16 * lane + phase;
}

// Cycle of tap 0 of chip n of a frame pushed by push_exact with distance_for(d, extra, lane, phase)
inline uint64_t chip_cycle(const Frame& f, int extra_cycles, int lane, uint64_t chip) {
  uint64_t c0 = f.push_cycle + kArmLatency + kDecideLatency + al::kLeadFixed + static_cast<uint64_t>(max_lead(f.d)) +
                static_cast<uint64_t>(extra_cycles);
  return (c0 * 5 + static_cast<uint64_t>(lane) + 4 * chip) / 5;
}

inline void fill_buffer(Bench& b, int buffer, uint32_t seed) {
  std::vector<uint8_t> bytes(1024);
  uint32_t x = seed;
  for (auto& v : bytes) {
    x = x * 1664525u + 1013904223u;
    v = static_cast<uint8_t>(x >> 24);
  }
  b.write_buffer(buffer, bytes);
}

inline void settle(Bench& b, uint64_t limit = 3000000) {
  b.wait_quiet(limit);
  b.check_batch();
}

// ERROR holds exactly these bits; then clear them all
inline void expect_errors(Bench& b, uint32_t bits, const char* what) {
  uint32_t err = b.expect_read(reg::kError, false, "ERROR");
  if (err != bits) b.fail("%s: ERROR 0x%03x, expected 0x%03x", what, err, bits);
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
}

// Word of a TX buffer as the bench last wrote it, and its update after a write of some byte lanes
inline uint32_t mirror_word(Bench& b, int buffer, uint32_t offset) {
  uint32_t word = 0;
  for (uint32_t j = 0; j < 4; j++) word |= static_cast<uint32_t>(b.mirror()[1024 * static_cast<size_t>(buffer) + offset + j]) << (8 * j);
  return word;
}

inline void mirror_write(Bench& b, int buffer, uint32_t offset, uint32_t data, uint32_t lanes) {
  for (uint32_t j = 0; j < 4; j++)
    if ((lanes >> j) & 1) b.mirror()[1024 * static_cast<size_t>(buffer) + offset + j] = static_cast<uint8_t>(data >> (8 * j));
}

// A transfer held over reset is performed in the first cycle after it, with no wait state, and
// the next address phase is taken in its last data-phase cycle
inline void expect_first_after_reset(Bench& b, const std::vector<Beat>& beats, const char* what) {
  if (beats.empty()) return;
  const Beat& held = beats[0];
  uint64_t performed = held.error ? held.data_cycle - 1 : held.data_cycle;
  if (held.addr_cycle + 1 != b.reset_end() || performed != b.reset_end())
    b.fail("%s: held transfer with address phase in cycle %llu performed in cycle %llu, expected %llu and %llu", what,
           static_cast<unsigned long long>(held.addr_cycle), static_cast<unsigned long long>(performed),
           static_cast<unsigned long long>(b.reset_end() - 1), static_cast<unsigned long long>(b.reset_end()));
  if (beats.size() > 1 && beats[1].addr_cycle != b.reset_end() + (held.error ? 1 : 0))
    b.fail("%s: next address phase in cycle %llu, expected %llu", what, static_cast<unsigned long long>(beats[1].addr_cycle),
           static_cast<unsigned long long>(b.reset_end() + (held.error ? 1 : 0)));
}

}  // namespace tb
