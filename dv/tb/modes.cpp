// Test-mode top-level cases

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

using namespace tb;

using Trace = std::vector<std::pair<uint64_t, uint32_t>>;

// Write once and read in the following cycles, returning the write's data-phase cycle
uint64_t write_then_trace(Bench& b, uint32_t addr, uint32_t data, uint32_t trace_addr, int reads, bool expect_error,
                          Trace& trace) {
  std::vector<Beat> beats(static_cast<size_t>(reads) + 1);
  beats[0].addr = addr;
  beats[0].write = true;
  beats[0].wdata = data;
  for (int k = 1; k <= reads; k++) beats[static_cast<size_t>(k)].addr = trace_addr;
  b.transfer(beats);
  if (beats[0].error != expect_error)
    b.fail("write 0x%08x to 0x%03x: expected %s, got %s", data, addr, expect_error ? "ERROR" : "OKAY",
           beats[0].error ? "ERROR" : "OKAY");
  trace.clear();
  for (int k = 1; k <= reads; k++) {
    const Beat& r = beats[static_cast<size_t>(k)];
    if (r.error) b.fail("read of 0x%03x got ERROR", trace_addr);
    trace.push_back({r.data_cycle, r.rdata});
  }
  return beats[0].data_cycle;
}

// Each read shows the register as it was in its data-phase cycle or the cycle before
void check_trace(Bench& b, const Trace& trace, uint32_t mask, const std::function<uint32_t(uint64_t)>& expected,
                 const char* what) {
  for (const auto& [cycle, value] : trace) {
    uint32_t seen = value & mask;
    if (seen != expected(cycle) && seen != expected(cycle - 1)) {
      b.fail("%s: read in cycle %llu gives 0x%08x, expected 0x%08x", what, static_cast<unsigned long long>(cycle), seen,
             expected(cycle));
      return;
    }
  }
}

uint32_t mode_value(int mode, bool active) { return static_cast<uint32_t>(mode) | (active ? reg::kTestActive : 0u); }

// Enter a mode and check that ACTIVE rises in the next cycle
uint64_t enter_mode(Bench& b, int mode) {
  Trace trace;
  uint64_t c_w = write_then_trace(b, reg::kTestCtrl, static_cast<uint32_t>(mode), reg::kTestCtrl, 3, false, trace);
  check_trace(b, trace, 0x13, [&](uint64_t c) { return c >= c_w + 1 ? mode_value(mode, true) : 0u; }, "TEST_CTRL at entry");
  return c_w;
}

// Push a descriptor that a test mode holds in the queue
int push_held(Bench& b, al::Desc d, uint64_t t_first) {
  set_first(d, t_first & kMask);
  b.set_queue_held(true);
  int id = b.push(d);
  b.set_queue_held(false);
  return id;
}

// Release a held frame for arming in a window of cycles
void release_held(Bench& b, int id, uint64_t from, uint64_t to) {
  if (id < 0) return;
  b.frame(id).arm_lo = static_cast<int64_t>(from);
  b.frame(id).arm_hi = static_cast<int64_t>(to);
}

uint32_t queue_count(Bench& b) { return b.expect_read(reg::kQueueStatus, false, "QUEUE_STATUS") & 7; }

// CW

void cw_burst(Bench& b, int8_t value, int cycles) {
  b.expect_write(reg::kTestCw, static_cast<uint8_t>(value), false, "TEST_CW");
  uint64_t c_w = enter_mode(b, al::kTestCw);
  b.idle(static_cast<uint64_t>(cycles));
  Trace trace;
  uint64_t c_l = write_then_trace(b, reg::kTestCtrl, 0, reg::kTestCtrl, 4, false, trace);
  check_trace(b, trace, reg::kTestActive, [&](uint64_t c) { return c <= c_l + 1 ? reg::kTestActive : 0u; },
              "TEST_CTRL.ACTIVE at CW exit");

  std::vector<std::pair<int64_t, int8_t>> samples;
  for (uint64_t c = c_w + kCwLatency; c <= c_l + kCwLatency - 1; c++)
    for (int l = 0; l < 5; l++) samples.push_back({static_cast<int64_t>(c * 5 + static_cast<uint64_t>(l)), value});
  b.expect_samples(samples);
  for (int e = 0; e < 3; e++)
    b.expect_window(e, static_cast<int64_t>(c_w + kCwLatency), static_cast<int64_t>(c_l + kCwLatency - 1));
  std::printf("  CW %d from cycle %llu to %llu\n", value, static_cast<unsigned long long>(c_w + kCwLatency),
              static_cast<unsigned long long>(c_l + kCwLatency - 1));
}

void test_cw(Bench& b) {
  fill_buffer(b, 0, 70);
  for (int8_t value : {int8_t{0x35}, int8_t{-128}, int8_t{127}, int8_t{-1}}) {
    cw_burst(b, value, 40 + (value & 7));
    settle(b);
  }

  std::printf("  entry refused while a frame is armed\n");
  al::Desc d = base_desc();
  int id = push_exact(b, d, distance_for(d, 600, 2, 2));
  b.expect_write(reg::kTestCw, 0x44, false, "TEST_CW");
  b.expect_write(reg::kTestCtrl, al::kTestCw, true, "CW entry while busy");
  expect_errors(b, reg::kErrModeRefused, "CW entry while busy");
  if (b.expect_read(reg::kTestCtrl, false, "TEST_CTRL") != 0) b.fail("TEST_CTRL changed by a refused entry");
  b.frame(id).expect = Expect::kSent;
  settle(b);

  // Send other requests while CW runs
  std::printf("  in CW: another mode, the same mode, a new TEST_CW, an abort, a time load and a push\n");
  b.expect_write(reg::kTestCw, 0x66, false, "TEST_CW");
  uint64_t c_w = enter_mode(b, al::kTestCw);
  b.expect_write(reg::kTestCtrl, al::kTestPn, true, "PN entry during CW");
  expect_errors(b, reg::kErrModeRefused, "PN entry during CW");
  b.expect_write(reg::kTestCtrl, al::kTestCw, false, "CW written again");
  expect_errors(b, 0, "CW written again");
  b.expect_write(reg::kTestCw, 0x12, false, "TEST_CW during CW");
  b.expect_write(reg::kCtrl, 1, false, "CTRL.ABORT during CW");
  b.load_time(0x1000000, false);
  expect_errors(b, reg::kErrTimeLoadBusy, "TIME_LOAD during CW");
  int held = push_held(b, base_desc(), b.now_time() + 2000 * 80);
  b.idle(100);
  if (queue_count(b) != 1) b.fail("a push during CW was not held in the queue");
  uint32_t st = b.status();
  if (!(st & reg::kStatusTestActive) || !(st & reg::kStatusBusy)) b.fail("STATUS 0x%08x in CW", st);
  Trace trace;
  uint64_t c_l = write_then_trace(b, reg::kTestCtrl, 0, reg::kTestCtrl, 4, false, trace);
  std::vector<std::pair<int64_t, int8_t>> samples;
  for (uint64_t c = c_w + kCwLatency; c <= c_l + kCwLatency - 1; c++)
    for (int l = 0; l < 5; l++) samples.push_back({static_cast<int64_t>(c * 5 + static_cast<uint64_t>(l)), 0x66});
  b.expect_samples(samples);
  for (int e = 0; e < 3; e++)
    b.expect_window(e, static_cast<int64_t>(c_w + kCwLatency), static_cast<int64_t>(c_l + kCwLatency - 1));
  release_held(b, held, c_l + kCwLatency, c_l + kCwLatency + 16);
  settle(b);
}

// PN

struct PnRun {
  uint64_t c_w = 0;
  uint64_t c_l = 0;
  uint64_t c31 = 0;
  int words = 0;
};

// Samples of the first 4K PN chips from the start cycle on
std::vector<std::pair<int64_t, int8_t>> pn_samples(uint16_t seed, int shape, int gain, size_t chips, uint64_t c_s) {
  std::vector<int8_t> samples = al::shape_frame(al::pn_chips(seed, chips), 0, shape, gain);
  std::vector<std::pair<int64_t, int8_t>> out;
  for (size_t k = 0; k < samples.size(); k++)
    if (samples[k] != 0) out.push_back({static_cast<int64_t>(c_s * 5 + k), samples[k]});
  return out;
}

// Run PN from entry to exit. A push made while it runs is held and armed once ACTIVE falls.
PnRun pn_burst(Bench& b, uint16_t seed, int shape, int gain, uint64_t leave_after,
               const std::function<int()>& during = nullptr) {
  PnRun run;
  uint32_t pn = seed | (static_cast<uint32_t>(shape) << 16) | (static_cast<uint32_t>(gain) << 24);
  b.expect_write(reg::kTestPn, pn, false, "TEST_PN");
  run.c_w = enter_mode(b, al::kTestPn);
  uint64_t c_s = run.c_w + kPnStartDelay;
  b.expect_write(reg::kTestPn, pn ^ 0x3F017FFF, false, "TEST_PN during PN");
  int held = during ? during() : -1;
  if (held >= 0 && queue_count(b) != 1) b.fail("a push during PN was not held in the queue");
  b.run_until(run.c_w + leave_after - 1);
  Trace trace;
  run.c_l = write_then_trace(b, reg::kTestCtrl, 0, reg::kTestCtrl, 64, false, trace);
  b.idle(20);

  // Bound the word count by the chips already on the bus at the stop and by PN_STOP_BOUND
  auto tap0_cycle = [&](uint64_t i) { return (c_s * 5 + 4 * i) / 5; };
  uint64_t bound = std::max(c_s, run.c_l + kPnStopBound);
  int k_hi = 1;
  while (tap0_cycle(4 * static_cast<uint64_t>(k_hi + 1) - 4) <= bound) k_hi++;
  uint64_t needed = 0;
  while (tap0_cycle(needed) < run.c_l) needed++;
  int k_lo = std::max<int>(1, static_cast<int>((needed + 3) / 4));

  // Pick the word count that the lane bus shows
  const auto& seen = b.seen();
  int64_t g_from = static_cast<int64_t>(c_s * 5);
  std::vector<std::pair<int64_t, int8_t>> shown;
  for (const auto& s : seen)
    if (s.first >= g_from) shown.push_back(s);
  run.words = 0;
  for (int k = k_lo; k <= k_hi && run.words == 0; k++) {
    if (pn_samples(seed, shape, gain, 4 * static_cast<size_t>(k), c_s) == shown) run.words = k;
  }
  if (run.words == 0) {
    b.fail("PN seed 0x%04x: no stream of K whole words, K from %d to %d, matches the lane bus", seed, k_lo, k_hi);
    run.words = k_hi;
  }
  uint64_t last = 4 * static_cast<uint64_t>(run.words) - 1;
  run.c31 = (c_s * 5 + 4 * last + 31) / 5;
  std::printf("  PN seed 0x%04x shape %d gain %d: %d word%s, last word from cycle %llu (bound %llu), enables low from %llu\n",
              seed, shape, gain, run.words, run.words == 1 ? "" : "s", static_cast<unsigned long long>(tap0_cycle(last - 3)),
              static_cast<unsigned long long>(bound), static_cast<unsigned long long>(run.c31 + 1));

  b.expect_samples(pn_samples(seed, shape, gain, 4 * static_cast<size_t>(run.words), c_s));
  for (int e = 0; e < 3; e++) b.expect_window(e, static_cast<int64_t>(run.c_w + kCwLatency), static_cast<int64_t>(run.c31));
  check_trace(b, trace, reg::kTestActive, [&](uint64_t c) { return c <= run.c31 ? reg::kTestActive : 0u; },
              "TEST_CTRL.ACTIVE at PN exit");
  release_held(b, held, run.c31 + 1, run.c31 + 17);
  return run;
}

void test_pn(Bench& b) {
  fill_buffer(b, 0, 71);
  struct Case {
    uint16_t seed;
    int shape;
    int gain;
    uint64_t leave_after;
  };
  const Case cases[] = {{0x1ACE, 0, 63, 2400}, {0x7FFF, 1, 63, 2601}, {0x0001, 0, 21, 2203}, {0x4D2B, 1, 21, 3102}};
  for (const Case& c : cases) {
    pn_burst(b, c.seed, c.shape, c.gain, c.leave_after);
    uint32_t rec = b.expect_read(reg::kRecStatus, false, "REC_STATUS");
    if (rec & 1) b.fail("PN wrote a completion record");
    settle(b);
  }

  std::printf("  PN left before its first chip: one word\n");
  PnRun run = pn_burst(b, 0x2222, 0, 40, 6);
  if (run.words != 1) b.fail("PN left before its start sent %d words, expected 1", run.words);
  settle(b);

  std::printf("  push during PN, sent after the mode is left\n");
  al::Desc d = base_desc();
  d.psdu_len = 5;
  pn_burst(b, 0x5555, 0, 63, 1500, [&]() { return push_held(b, d, b.now_time() + 6000 * 80); });
  settle(b);
}

// Repeated frame

// The airtime formula of the specification, checked against the model
uint64_t checked_airtime(Bench& b, const al::Desc& d) {
  uint64_t l = d.sym_len == al::kSym512 ? 512 : d.sym_len == al::kSym128 ? 128 : 32;
  uint64_t l_phr = std::min<uint64_t>(4 * l, 512);
  uint64_t n = d.sts_mode ? uint64_t{1} << d.sts_segments : 0;
  uint64_t c_sts = d.sts_mode ? 32768 * n + 512 * (n + 1) : 0;
  uint64_t c_pay = 0;
  if (d.psdu_len > 0) {
    uint64_t data = (8 * static_cast<uint64_t>(d.psdu_len) + 5) / 6;
    uint64_t coded = data + 8 * ((data + 54) / 55);
    c_pay = (6 * coded + 6) * l;
  }
  uint64_t airtime = 64 * (508 * (static_cast<uint64_t>(d.preamble_len) + 8) + c_sts + 78 * l_phr + c_pay);
  if (al::airtime_units(d) != airtime)
    b.fail("model airtime %llu units, the specification's formula gives %llu",
           static_cast<unsigned long long>(al::airtime_units(d)), static_cast<unsigned long long>(airtime));
  if (frame_chip_count(d) * 64 != airtime) b.fail("model chip count disagrees with the airtime formula");
  return airtime;
}

void enter_repeat(Bench& b, uint64_t interval) {
  b.expect_write(reg::kTestRepeat, static_cast<uint32_t>(interval), false, "TEST_REPEAT");
  enter_mode(b, al::kTestRepeat);
}

// The repeated descriptor, pushed with its wait states, distance units after its earliest decision
int push_repeated(Bench& b, al::Desc d, int64_t distance) {
  b.stage(d);
  uint64_t data_cycle = b.cycle() + 5 + kRepeatPushWait;
  set_first(d, (b.time_at(data_cycle + kArmLatency + kDecideLatency) + static_cast<uint64_t>(distance)) & kMask);
  b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
  b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
  b.set_push_waits(kRepeatPushWait);
  b.set_queue_held(true);
  int id = b.push_staged(d);
  b.set_push_waits(0);
  b.set_queue_held(false);
  if (id < 0) return id;
  Frame& f = b.frame(id);
  if (f.push_cycle != data_cycle)
    b.fail("repeated push completed in cycle %llu, expected %llu after %d wait states",
           static_cast<unsigned long long>(f.push_cycle), static_cast<unsigned long long>(data_cycle), kRepeatPushWait);
  f.arm_lo = static_cast<int64_t>(data_cycle) + kArmLatency;
  f.arm_hi = static_cast<int64_t>(data_cycle) + 8;
  return id;
}

// Repetitions 1 to count-1 with their statuses, and the cycles of each repetition on the lane bus
struct Repeat {
  int base = -1;
  uint64_t interval = 0;
  uint64_t airtime = 0;

  uint64_t t_first(Bench& b, int k) const {
    const Frame& f = b.frame(base);
    return (al::t_first_from_t_r(f.d, al::t_r_at_time(f.d)) + static_cast<uint64_t>(k) * interval) & kMask;
  }
  uint64_t cycle_of(Bench& b, uint64_t t) const {
    const Frame& f = b.frame(base);
    return static_cast<uint64_t>(b.sample_g(t >> 4, f.epoch_cycle, f.epoch_time)) / 5;
  }
  uint64_t first_cycle(Bench& b, int k) const { return cycle_of(b, t_first(b, k)); }
  uint64_t last_cycle(Bench& b, int k) const { return cycle_of(b, t_first(b, k) + airtime - 64); }
  uint64_t tail_cycle(Bench& b, int k) const {
    const Frame& f = b.frame(base);
    uint64_t g = static_cast<uint64_t>(b.sample_g((t_first(b, k) + airtime - 64) >> 4, f.epoch_cycle, f.epoch_time));
    return (g + 31) / 5;
  }
  uint64_t middle_cycle(Bench& b, int k) const { return cycle_of(b, t_first(b, k) + airtime / 2); }
};

Repeat start_repeat(Bench& b, const al::Desc& d, uint64_t interval, int64_t distance, const std::vector<Expect>& statuses) {
  Repeat r;
  r.interval = interval;
  r.airtime = checked_airtime(b, d);
  enter_repeat(b, interval);
  r.base = push_repeated(b, d, distance);
  if (r.base < 0) return r;
  b.frame(r.base).expect = statuses.at(0);
  uint64_t t_r0 = al::t_r_at_time(b.frame(r.base).d);
  for (size_t k = 1; k < statuses.size(); k++)
    b.add_repetition(r.base, al::t_r_repetition(t_r0, static_cast<uint32_t>(interval), k), statuses[k]);
  return r;
}

uint64_t stop_repeat(Bench& b) {
  b.expect_write(reg::kTestCtrl, 0, false, "stop request");
  return b.last_beat().data_cycle;
}

al::Desc repeat_desc() {
  al::Desc d = base_desc();
  d.psdu_len = 12;
  d.auto_hdr = true;
  d.lead = {20, 10, 100};
  d.lag = {5, 5, 400};
  return d;
}

void test_repeat_on_time(Bench& b) {
  fill_buffer(b, 0, 72);
  al::Desc d = repeat_desc();
  uint64_t airtime = checked_airtime(b, d);
  uint64_t interval = airtime + 300 * 80 + 37;
  std::printf("  airtime %llu units, interval %llu, four repetitions\n", static_cast<unsigned long long>(airtime),
              static_cast<unsigned long long>(interval));
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 1, 3), {Expect::kSent, Expect::kSent, Expect::kSent, Expect::kSent});
  if (r.base < 0) return;
  b.run_until(r.middle_cycle(b, 3));
  std::printf("  stop request in the middle of repetition 3\n");
  stop_repeat(b);
  settle(b);
}

void test_repeat_late(Bench& b) {
  fill_buffer(b, 0, 73);

  // Repeat at exactly the airtime. Each repetition is decided too close to its start, so every other one is late.
  al::Desc d = repeat_desc();
  uint64_t airtime = checked_airtime(b, d);
  std::printf("  interval equal to the airtime: SENT and LATE alternate\n");
  Repeat r = start_repeat(b, d, airtime, distance_for(d, 40, 2, 9),
                          {Expect::kSent, Expect::kLate, Expect::kSent, Expect::kLate, Expect::kSent});
  if (r.base < 0) return;
  b.run_until(r.middle_cycle(b, 4));
  stop_repeat(b);
  settle(b);

  // Make a repetition late by a lead that the low enables must meet in full
  al::Desc e = repeat_desc();
  e.lead = {10, 10, 4000};
  e.lag = {5, 5, 5};
  e.buffer = 1;
  fill_buffer(b, 1, 74);
  uint64_t interval = airtime + 300 * 80;
  int64_t distance = static_cast<int64_t>(al::kLeadFixed + 2000) * 80 - static_cast<int64_t>(interval);
  std::printf("  first repetition in the past, second 2128 cycles ahead against a 4000-cycle lead, then on time\n");
  Repeat s = start_repeat(b, e, interval, distance, {Expect::kLate, Expect::kLate, Expect::kSent, Expect::kSent});
  if (s.base < 0) return;
  b.run_until(s.middle_cycle(b, 3));
  stop_repeat(b);
  settle(b);
}

// Check that accesses to the owned buffer are refused while the other buffer stays open
void owned_accesses(Bench& b, const char* where) {
  uint32_t value = b.expect_read(reg::kTxBuf0 + 0x20, true, "owned read");
  if (value != 0) b.fail("%s: owned buffer read returned 0x%08x", where, value);
  b.expect_write(reg::kTxBuf0 + 0x20, 0xDEADBEEF, true, "owned write");
  if (b.write(reg::kTxBuf0 + 0x1, 0x77, 0)) b.fail("%s: owned byte write got OKAY", where);
  expect_errors(b, reg::kErrBufOwned, where);
  uint32_t st = b.status();
  if (!(st & reg::kStatusBuf0)) b.fail("%s: STATUS 0x%08x shows buffer 0 free", where, st);
  b.expect_write(reg::kTxBuf1 + 0x40, 0x0BADF00D, false, "free buffer write");
  for (int j = 0; j < 4; j++) b.mirror()[1024 + 0x40 + static_cast<size_t>(j)] = static_cast<uint8_t>(0x0BADF00Du >> (8 * j));
}

void test_repeat_owned_buffer(Bench& b) {
  fill_buffer(b, 0, 75);
  al::Desc d = repeat_desc();
  uint64_t interval = checked_airtime(b, d) + 300 * 80;
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 0, 0), {Expect::kSent, Expect::kSent, Expect::kSent});
  if (r.base < 0) return;
  for (int k = 0; k < 2; k++) {
    b.run_until(r.middle_cycle(b, k));
    std::printf("  host accesses during repetition %d and in the gap after it\n", k);
    owned_accesses(b, "during a repetition");
    b.run_until(r.tail_cycle(b, k) + 60);
    owned_accesses(b, "between repetitions");
  }
  b.run_until(r.middle_cycle(b, 2));
  stop_repeat(b);
  settle(b);

  // Check that the refused writes left the payload as it was
  for (uint32_t off : {0x0u, 0x20u}) {
    uint32_t want = 0;
    for (int j = 0; j < 4; j++) want |= static_cast<uint32_t>(b.mirror()[off + static_cast<uint32_t>(j)]) << (8 * j);
    uint32_t value = b.expect_read(reg::kTxBuf0 + off, false, "released buffer read");
    if (value != want) b.fail("buffer 0 word 0x%03x reads 0x%08x after refused writes, expected 0x%08x", off, value, want);
  }
}

void test_repeat_flush(Bench& b) {
  fill_buffer(b, 0, 76);
  fill_buffer(b, 1, 77);
  al::Desc d = repeat_desc();
  uint64_t interval = checked_airtime(b, d) + 300 * 80;
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 3, 12), {Expect::kSent, Expect::kSent, Expect::kSent});
  if (r.base < 0) return;

  // Queue two descriptors behind the repeated one, on both buffers
  al::Desc e = base_desc();
  e.buffer = 1;
  for (int k = 0; k < 2; k++) {
    int id = push_held(b, e, b.now_time() + 400000 * 80);
    if (id >= 0) b.frame(id).expect = Expect::kFlushed;
    e.buffer = 0;
  }
  if (queue_count(b) != 2) b.fail("queue does not hold the two descriptors behind the repeated one");

  b.run_until(r.middle_cycle(b, 1));
  std::printf("  flush during repetition 1 drops only the two queued descriptors\n");
  b.flush();
  b.idle(4);
  if (queue_count(b) != 0) b.fail("queue not empty after the flush");
  uint32_t st = b.status();
  if ((st & (reg::kStatusBuf0 | reg::kStatusBuf1)) != reg::kStatusBuf0)
    b.fail("STATUS 0x%08x after the flush, expected buffer 0 owned alone", st);
  owned_accesses(b, "after the flush");
  b.run_until(r.middle_cycle(b, 2));
  stop_repeat(b);
  settle(b);
}

void test_repeat_abort(Bench& b) {
  fill_buffer(b, 0, 78);
  fill_buffer(b, 1, 79);
  al::Desc d = repeat_desc();
  uint64_t interval = checked_airtime(b, d) + 300 * 80;
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 4, 1), {Expect::kSent, Expect::kAborted});
  if (r.base < 0) return;
  uint64_t abort_at = r.middle_cycle(b, 1);
  al::Desc e = base_desc();
  e.buffer = 1;
  int held = push_held(b, e, b.time_at(abort_at + 3000));

  b.run_until(abort_at - 2);
  std::printf("  abort during repetition 1, a descriptor queued behind\n");
  b.abort();
  release_held(b, held, b.abort_cycle() + kAbortHold, b.abort_cycle() + kAbortHold + 24);
  b.idle(30);
  uint32_t ctrl = b.expect_read(reg::kTestCtrl, false, "TEST_CTRL");
  if (ctrl & reg::kTestActive) b.fail("TEST_CTRL 0x%08x: the abort did not end repeated-frame mode", ctrl);
  settle(b);
  b.expect_write(reg::kTestCtrl, 0, false, "TEST_CTRL clear");
}

void test_repeat_exit_armed(Bench& b) {
  fill_buffer(b, 0, 80);
  fill_buffer(b, 1, 81);
  al::Desc d = repeat_desc();
  uint64_t interval = checked_airtime(b, d) + 300 * 80;
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 2, 5), {Expect::kSent, Expect::kSent, Expect::kSent});
  if (r.base < 0) return;
  al::Desc g = base_desc();
  g.buffer = 1;
  int held = push_held(b, g, r.t_first(b, 2) + r.airtime + 3000 * 80);

  // Stop after repetition 1 has left the lane bus, with repetition 2 armed
  b.run_until(r.tail_cycle(b, 1) + 20);
  b.drain_records();
  std::printf("  stop request between repetitions 1 and 2, with 2 armed\n");
  uint64_t stop = stop_repeat(b);
  if (stop + 50 > r.first_cycle(b, 2)) b.fail("stop request too close to repetition 2");

  // Read STATUS in every cycle around the last record. The buffer is released with it and ACTIVE falls a cycle later.
  b.run_until(r.last_cycle(b, 2) - 10);
  std::vector<Beat> polls(60);
  for (auto& p : polls) p.addr = reg::kStatus;
  b.transfer(polls);
  int first_record = -1;
  for (size_t k = 0; k < polls.size(); k++) {
    uint32_t v = polls[k].rdata;
    uint32_t count = (v >> 4) & 15;
    bool owned = v & reg::kStatusBuf0;
    bool active = v & reg::kStatusTestActive;
    if (count == 0 && (!owned || !active)) {
      b.fail("STATUS 0x%08x in cycle %llu before the last record: buffer 0 or ACTIVE already released", v,
             static_cast<unsigned long long>(polls[k].data_cycle));
      break;
    }
    if (count >= 1 && first_record < 0) {
      first_record = static_cast<int>(k);
      uint32_t before = k > 0 ? polls[k - 1].rdata : 0;
      if (owned) b.fail("buffer 0 still owned with the last record written (STATUS 0x%08x)", v);
      if (!active)
        b.fail("ACTIVE fell with the release in cycle %llu, not in the cycle after (STATUS 0x%08x, one cycle earlier 0x%08x)",
               static_cast<unsigned long long>(polls[k].data_cycle), v, before);
    } else if (first_record >= 0 && static_cast<int>(k) > first_record && (owned || active)) {
      b.fail("STATUS 0x%08x in cycle %llu, %d cycles after the last record", v,
             static_cast<unsigned long long>(polls[k].data_cycle), static_cast<int>(k) - first_record);
      break;
    }
  }
  if (first_record < 0) {
    b.fail("no record for repetition 2 within 60 cycles of its last chip");
  } else {
    uint64_t released = polls[static_cast<size_t>(first_record)].data_cycle;
    std::printf("  last record and release in cycle %llu\n", static_cast<unsigned long long>(released));
    release_held(b, held, released - 1, released + 24);
  }
  settle(b);

  // Own and release the buffer once more with an ordinary frame
  al::Desc h = base_desc();
  push_exact(b, h, distance_for(h, 10, 1, 1));
  if (!(b.status() & reg::kStatusBuf0)) b.fail("buffer 0 not owned by a new frame after repeated-frame mode");
  settle(b);
}

void test_repeat_interval(Bench& b) {
  fill_buffer(b, 0, 82);
  fill_buffer(b, 1, 83);
  al::Desc d = base_desc();
  set_sts(d, al::kStsAfterPayload, 0, 82);
  d.psdu_len = 0;
  uint64_t airtime = checked_airtime(b, d);
  al::Desc plain = d;
  plain.sts_mode = al::kStsOff;
  std::printf("  airtime %llu units with the STS, %llu without\n", static_cast<unsigned long long>(airtime),
              static_cast<unsigned long long>(al::airtime_units(plain)));

  // Refuse an interval one unit short, after the wait states
  enter_repeat(b, airtime - 1);
  b.stage(d);
  b.set_push_waits(kRepeatPushWait);
  b.push_staged(d, true);
  b.set_push_waits(0);
  std::printf("  interval one unit below the airtime: ERROR after %d low cycles\n", b.last_beat().waits);
  expect_errors(b, reg::kErrPushInvalid, "repeated push with a short interval");
  if (queue_count(b) != 0) b.fail("a refused repeated push reached the queue");
  b.expect_write(reg::kTestCtrl, 0, false, "stop request with nothing armed");
  b.idle(2);
  if (b.expect_read(reg::kTestCtrl, false, "TEST_CTRL") != 0) b.fail("repeated-frame mode not left at once");

  // Accept exactly the airtime, then push once more without wait states
  std::printf("  interval equal to the airtime: accepted\n");
  Repeat r = start_repeat(b, d, airtime, distance_for(d, 40, 1, 8), {Expect::kSent});
  if (r.base < 0) return;
  al::Desc e = base_desc();
  e.buffer = 1;
  int held = push_held(b, e, r.t_first(b, 0) + airtime + 4000 * 80);
  b.run_until(r.middle_cycle(b, 0));
  stop_repeat(b);
  uint64_t c31 = r.tail_cycle(b, 0);
  release_held(b, held, c31, c31 + kRecordLatency + 24);
  settle(b);
}

// Resets in the test modes, each with a transfer in the last reset cycle and one in the first after

void test_reset_modes(Bench& b) {
  fill_buffer(b, 0, 84);

  std::printf("  reset in CW\n");
  b.expect_write(reg::kTestCw, 0x5C, false, "TEST_CW");
  uint64_t c_w = enter_mode(b, al::kTestCw);
  b.idle(150);
  std::vector<std::pair<int64_t, int8_t>> samples;
  for (uint64_t c = c_w + kCwLatency; c < b.cycle() + 20; c++)
    for (int l = 0; l < 5; l++) samples.push_back({static_cast<int64_t>(c * 5 + static_cast<uint64_t>(l)), 0x5C});
  b.expect_samples(samples);
  for (int e = 0; e < 3; e++) b.expect_window(e, static_cast<int64_t>(c_w + kCwLatency), static_cast<int64_t>(b.cycle() + 20));
  std::vector<Beat> beats(2);
  beats[0].addr = reg::kTestCtrl;
  beats[1].addr = reg::kStatus;
  b.reset_with_transfers(4, beats);
  expect_first_after_reset(b, beats, "TEST_CTRL read held over the reset in CW");
  if (beats[0].error || beats[0].rdata != 0) b.fail("TEST_CTRL read over the reset in CW gives 0x%08x", beats[0].rdata);
  if (beats[1].error || beats[1].rdata != 0) b.fail("STATUS read after the reset in CW gives 0x%08x", beats[1].rdata);
  b.check_batch();
  cw_burst(b, 0x21, 30);
  settle(b);

  std::printf("  reset in PN\n");
  const uint16_t seed = 0x3C3C;
  b.expect_write(reg::kTestPn, seed | (1u << 16) | (50u << 24), false, "TEST_PN");
  c_w = enter_mode(b, al::kTestPn);
  uint64_t c_s = c_w + kPnStartDelay;
  b.run_until(c_s + 700);
  uint64_t reset_at = b.cycle();
  size_t chips = 0;
  while ((c_s * 5 + 4 * chips) / 5 < reset_at) chips++;
  b.expect_samples(pn_samples(seed, 1, 50, chips, c_s));
  for (int e = 0; e < 3; e++) b.expect_window(e, static_cast<int64_t>(c_w + kCwLatency), static_cast<int64_t>(reset_at + 20));
  std::vector<Beat> pair(2);
  pair[0].addr = reg::kTestCw;
  pair[0].write = true;
  pair[0].wdata = 0x22;
  pair[1].addr = reg::kTestCw;
  b.reset_with_transfers(3, pair);
  expect_first_after_reset(b, pair, "TEST_CW write held over the reset in PN");
  if (pair[0].error) b.fail("TEST_CW write held over the reset in PN got ERROR");
  if (pair[1].error || pair[1].rdata != 0x22) b.fail("TEST_CW read in the first cycle after reset gives 0x%08x", pair[1].rdata);
  b.check_batch();
  if (b.expect_read(reg::kTestCtrl, false, "TEST_CTRL") != 0) b.fail("PN still set after reset");

  std::printf("  reset during repetition 1 of repeated-frame mode\n");
  al::Desc d = repeat_desc();
  uint64_t interval = checked_airtime(b, d) + 300 * 80;
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 3, 3), {Expect::kSent, Expect::kSent});
  if (r.base < 0) return;
  b.run_until(r.middle_cycle(b, 1));
  std::vector<Beat> seq(2);
  seq[0].addr = reg::kSeqNext;
  seq[0].write = true;
  seq[0].wdata = 0x81;
  seq[1].addr = reg::kStatus;
  b.reset_with_transfers(6, seq);
  expect_first_after_reset(b, seq, "SEQ_NEXT write held over the reset in repeated-frame mode");
  if (seq[0].error) b.fail("SEQ_NEXT write held over the reset got ERROR");
  if (seq[1].error || seq[1].rdata != 0) b.fail("STATUS read after the reset in repeated-frame mode gives 0x%08x", seq[1].rdata);
  b.assume_seq_next(0x81);
  b.check_batch();

  // Send an ordinary frame after the reset
  al::Desc n = base_desc();
  n.auto_hdr = true;
  push_exact(b, n, distance_for(n, 10, 2, 2));
  settle(b);
}


// Reset in each wait state of a repeated push, which is then performed on the reset state
void test_reset_wait_push(Bench& b) {
  fill_buffer(b, 0, 85);
  al::Desc d = repeat_desc();
  uint64_t airtime = checked_airtime(b, d);
  for (int at = 0; at < kRepeatPushWait; at++) {
    int length = 1 + at % 3;
    enter_repeat(b, airtime + (at % 2 ? 300 * 80 : 0) - (at == 2 ? 1 : 0));
    al::Desc p = d;
    set_first(p, (b.now_time() + 20000 * 80) & kMask);
    b.stage(p);

    // The push's data phase waits from the cycle after its address phase
    std::printf("  reset of %d cycle%s in wait state %d of a repeated push, %s the airtime\n", length,
                length == 1 ? "" : "s", at + 1, at == 2 ? "one unit short of" : "at or above");
    std::vector<Beat> beats = {write_beat(reg::kDescPush, 1), read_beat(reg::kError), read_beat(reg::kQueueStatus),
                               read_beat(reg::kTestCtrl), read_beat(reg::kStatus)};
    uint64_t first = b.cycle();
    b.reset_during(first + 1 + static_cast<uint64_t>(at), length, first, beats);

    // The reset staging values make the push invalid, with no wait state outside the mode
    if (!beats[0].error) b.fail("push held over reset of reset staging values got OKAY");
    if (beats[0].data_cycle != b.reset_end() + 1)
      b.fail("held push answered in cycles %llu and %llu, expected %llu and %llu",
             static_cast<unsigned long long>(beats[0].data_cycle - 1), static_cast<unsigned long long>(beats[0].data_cycle),
             static_cast<unsigned long long>(b.reset_end()), static_cast<unsigned long long>(b.reset_end() + 1));
    if (beats[1].rdata != reg::kErrPushInvalid) b.fail("ERROR 0x%03x after the held push, expected PUSH_INVALID", beats[1].rdata);
    if (beats[2].rdata != 0) b.fail("QUEUE_STATUS %u after the held push", beats[2].rdata);
    if (beats[3].rdata != 0) b.fail("TEST_CTRL 0x%02x after the held push", beats[3].rdata);
    if (beats[4].rdata != 0) b.fail("STATUS 0x%08x after the held push", beats[4].rdata);
    for (size_t k = 1; k < beats.size(); k++)
      if (beats[k].error) b.fail("read of 0x%03x after the held push got ERROR", beats[k].addr);
    b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
    b.check_batch();
  }

  // The mode works again after the resets
  std::printf("  repeated-frame mode after the resets\n");
  uint64_t interval = airtime + 500 * 80;
  Repeat r = start_repeat(b, d, interval, distance_for(d, 40, 2, 6), {Expect::kSent, Expect::kSent});
  if (r.base < 0) return;
  b.run_until(r.middle_cycle(b, 1));
  stop_repeat(b);
  settle(b);
}

// Stop request swept across the arms of late repetitions

// Only the first arm is pinned (push + ARM_LATENCY). Later arms are bounded below by DECIDE_LATENCY + 2 cycles
// after the previous one and have no upper bound, so the repetition count is checked against a range and the arms
// are read back from the LATE records, each written in the cycle after its decision. A STATUS read may show the
// cycle before its data phase, and that one cycle is allowed on every observed edge.
constexpr int kStopSweepFirst = 10;
constexpr int kStopSweepCount = 16;

struct SweepPoll {
  uint64_t cycle;
  uint32_t status;
};

const char* record_name(int status) {
  static const char* const names[] = {"SENT", "LATE", "ABORTED", "FLUSHED", "UNDERRUN"};
  return status >= 0 && status <= 4 ? names[status] : "?";
}

// One entry into repeated-frame mode with a stop request at cycle push + offset
void stop_sweep_run(Bench& b, bool use_abort, int offset) {
  const char* how = use_abort ? "CTRL.ABORT" : "TEST_CTRL = 0";

  // Set up repetitions that all lie far in the past
  al::Desc d = repeat_desc();
  d.lead = {10, 10, 4000};
  d.lag = {5, 5, 5};
  uint64_t airtime = checked_airtime(b, d);
  uint64_t interval = airtime + 300 * 80;
  enter_repeat(b, interval);
  b.stage(d);
  uint64_t push_cycle = b.cycle() + 5 + kRepeatPushWait;
  uint64_t dec_time = b.time_at(push_cycle + kArmLatency + kDecideLatency);
  set_first(d, (dec_time - 20 * interval) & kMask);
  b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
  b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));

  // Stage the queued descriptor in the beats behind the repeated push
  al::Desc q = d;
  q.buffer = 1;
  q.lead = {10, 10, 100};
  q.lag = {5, 5, 10};
  set_first(q, b.time_at(push_cycle + 900));
  std::vector<Beat> staging(5);
  staging[0].addr = reg::kDescPush;
  staging[0].write = true;
  const uint32_t staged_addr[] = {reg::kDTimeLo, reg::kDTimeHi, reg::kDFrame, reg::kDTxEn + 8};
  const uint32_t staged_data[] = {static_cast<uint32_t>(q.sched_time), static_cast<uint32_t>(q.sched_time >> 32) & 0xFF,
                                  static_cast<uint32_t>(q.psdu_len) | (1u << 12) | (q.auto_hdr ? 1u << 16 : 0),
                                  static_cast<uint32_t>(q.lead[2]) | (static_cast<uint32_t>(q.lag[2]) << 16)};
  for (size_t k = 0; k < 4; k++) {
    staging[k + 1].addr = staged_addr[k];
    staging[k + 1].write = true;
    staging[k + 1].wdata = staged_data[k];
  }
  b.set_push_waits(kRepeatPushWait);
  b.set_queue_held(true);
  int base = b.push_staged_with(d, staging);
  b.set_push_waits(0);
  if (base < 0) {
    b.set_queue_held(false);
    return;
  }
  for (size_t k = 1; k < staging.size(); k++)
    if (staging[k].error) b.fail("staging write to 0x%03x got ERROR", staging[k].addr);
  Frame& first = b.frame(base);
  if (first.push_cycle != push_cycle)
    b.fail("repeated push completed in cycle %llu, expected %llu", static_cast<unsigned long long>(first.push_cycle),
           static_cast<unsigned long long>(push_cycle));
  first.expect = Expect::kLate;
  first.arm_lo = static_cast<int64_t>(push_cycle) + kArmLatency;
  first.arm_hi = first.arm_lo;

  // Push the queued descriptor, poll STATUS, refuse a buffer write, then stop
  uint64_t stop = push_cycle + static_cast<uint64_t>(offset);
  uint64_t queued_cycle = b.cycle() + 1;
  int64_t before = static_cast<int64_t>(stop) - static_cast<int64_t>(queued_cycle) - 4;
  if (before < 0) {
    b.fail("stop offset %d is too early for the queued push", offset);
    before = 0;
  }
  std::vector<Beat> beats(4 + static_cast<size_t>(before) + 40);
  beats[0].addr = reg::kDescPush;
  beats[0].write = true;
  for (size_t k = 1; k < beats.size(); k++) beats[k].addr = reg::kStatus;
  beats[2].addr = reg::kTxBuf0 + 0x80;
  beats[2].write = true;
  beats[2].wdata = 0x5A5A0000u | static_cast<uint32_t>(offset);
  size_t stop_index = 3 + static_cast<size_t>(before);
  beats[stop_index].addr = use_abort ? reg::kCtrl : reg::kTestCtrl;
  beats[stop_index].write = true;
  beats[stop_index].wdata = use_abort ? 1u : 0u;
  int queued = b.push_staged_with(q, beats);
  b.set_queue_held(false);
  if (beats[2].error != true) b.fail("offset %d: write to the owned buffer before the stop got OKAY", offset);
  if (beats[stop_index].error) b.fail("offset %d: %s got ERROR", offset, how);
  if (beats[stop_index].data_cycle != stop)
    b.fail("offset %d: stop data phase in cycle %llu, planned %llu", offset,
           static_cast<unsigned long long>(beats[stop_index].data_cycle), static_cast<unsigned long long>(stop));
  if (use_abort) b.note_abort(stop + 1);

  std::vector<SweepPoll> polls;
  for (size_t k = 1; k < beats.size(); k++) {
    if (beats[k].addr != reg::kStatus) continue;
    if (beats[k].error) b.fail("STATUS read got ERROR");
    polls.push_back({beats[k].data_cycle, beats[k].rdata});
  }
  expect_errors(b, reg::kErrBufOwned, "owned buffer write in the stop sweep");
  uint32_t ctrl = b.expect_read(reg::kTestCtrl, false, "TEST_CTRL after the stop");
  if (ctrl != 0) b.fail("offset %d: TEST_CTRL reads 0x%08x after the stop, expected 0", offset, ctrl);

  // Record writes seen as steps of the record count. Nothing pops the FIFO in this stretch.
  auto count_of = [](uint32_t v) { return static_cast<int>((v >> 4) & 15); };
  // A step seen in one poll happened after the previous poll, which the stop or an ERROR beat can leave further back.
  std::vector<uint64_t> written;
  std::vector<uint64_t> written_after;
  int count = 0;
  for (size_t k = 0; k < polls.size(); k++) {
    int now = count_of(polls[k].status);
    if (now < count) b.fail("offset %d: record count fell from %d to %d", offset, count, now);
    for (; count < now; count++) {
      written.push_back(k == 0 ? 0 : polls[k].cycle);
      written_after.push_back(k == 0 ? 0 : polls[k - 1].cycle);
    }
  }
  int repetitions = count;
  uint64_t arm0 = push_cycle + kArmLatency;
  int most = 1 + static_cast<int>((stop - arm0) / (kDecideLatency + 2));
  if (repetitions < 1 || repetitions > most)
    b.fail("offset %d: %d repetition records, expected 1 to %d for a stop %llu cycles after the first arm", offset,
           repetitions, most, static_cast<unsigned long long>(stop - arm0));

  // Ownership and ACTIVE around the release
  size_t free_at = polls.size();
  for (size_t k = 0; k < polls.size(); k++) {
    if (!(polls[k].status & reg::kStatusBuf0)) {
      free_at = k;
      break;
    }
  }
  uint64_t last_written = written.empty() ? 0 : written.back();
  bool after_stop = last_written > stop + 1;
  uint64_t released = 0;
  if (free_at == polls.size()) {
    b.fail("offset %d: buffer 0 still owned %zu cycles after the stop", offset, polls.size());
  } else {
    released = polls[free_at].cycle;
    for (size_t k = 0; k < polls.size(); k++) {
      bool owned = polls[k].status & reg::kStatusBuf0;
      bool active = polls[k].status & reg::kStatusTestActive;
      if (k < free_at && !active)
        b.fail("offset %d: ACTIVE low in cycle %llu while buffer 0 is owned", offset,
               static_cast<unsigned long long>(polls[k].cycle));
      if (k == free_at && !active)
        b.fail("offset %d: ACTIVE fell with the release in cycle %llu, not a cycle later", offset,
               static_cast<unsigned long long>(polls[k].cycle));
      if (k > free_at && (owned || active)) {
        b.fail("offset %d: STATUS 0x%08x in cycle %llu after the release", offset, polls[k].status,
               static_cast<unsigned long long>(polls[k].cycle));
        break;
      }
    }
    if ((polls[free_at].status & reg::kStatusBuf1) == 0) b.fail("offset %d: queued descriptor's buffer 1 not owned", offset);
    if (after_stop && count_of(polls[free_at].status) != repetitions)
      b.fail("offset %d: buffer 0 released in cycle %llu, the last record was written in cycle %llu", offset,
             static_cast<unsigned long long>(released), static_cast<unsigned long long>(last_written));
    uint64_t latest = stop + (use_abort ? 3 : 2);
    uint64_t earliest = last_written >= stop ? stop : stop + 1;
    if (!after_stop && (released < earliest || released > latest))
      b.fail("offset %d: nothing armed at the stop in cycle %llu, but buffer 0 released in cycle %llu", offset,
             static_cast<unsigned long long>(stop), static_cast<unsigned long long>(released));
  }

  // Register the repetitions the records show, the last one possibly aborted
  uint64_t t_r0 = al::t_r_at_time(b.frame(base).d);
  for (int k = 1; k < repetitions; k++) {
    Expect e = use_abort && k == repetitions - 1 ? Expect::kAny : Expect::kLate;
    b.add_repetition(base, al::t_r_repetition(t_r0, static_cast<uint32_t>(interval), static_cast<uint64_t>(k)), e);
  }
  if (use_abort && repetitions == 1) b.frame(base).expect = Expect::kAny;
  if (queued >= 0) {
    uint64_t from = std::max(released == 0 ? stop : released - 1, use_abort ? stop + 1 + kAbortHold : 0);
    release_held(b, queued, from, from + 24);
  }

  // Accept a buffer write once the mode has been left
  b.expect_write(reg::kTxBuf0 + 0x80, 0xC0DE0000u | static_cast<uint32_t>(offset), false, "write to the released buffer");
  for (int j = 0; j < 4; j++)
    b.mirror()[0x80 + static_cast<size_t>(j)] = static_cast<uint8_t>((0xC0DE0000u | static_cast<uint32_t>(offset)) >> (8 * j));

  // Check the records before the scoreboard takes them
  int seq0 = b.seq_next();
  b.wait_quiet(3000000);
  const auto& records = b.records();
  if (records.size() != static_cast<size_t>(repetitions) + 1)
    b.fail("offset %d: %zu records, expected %d repetitions and the queued frame", offset, records.size(), repetitions);
  std::string shown;
  for (size_t k = 0; k < records.size(); k++) {
    const Record& r = records[k];
    shown += std::string(k ? " " : "") + record_name(r.status);
    if (k == static_cast<size_t>(repetitions)) {
      if (r.status != al::kSent || r.buffer != 1) b.fail("offset %d: queued frame record %s buffer %d", offset, record_name(r.status), r.buffer);
      continue;
    }
    uint64_t t_r = al::t_r_repetition(t_r0, static_cast<uint32_t>(interval), k);
    if (r.seq != ((seq0 + static_cast<int>(k)) & 0xFF) || r.ts != t_r || r.buffer != 0)
      b.fail("offset %d: repetition %zu record seq %d ts 0x%010llx buffer %d, expected %d, 0x%010llx, 0", offset, k, r.seq,
             static_cast<unsigned long long>(r.ts), r.buffer, (seq0 + static_cast<int>(k)) & 0xFF,
             static_cast<unsigned long long>(t_r));
    bool last = k + 1 == static_cast<size_t>(repetitions);
    if (r.status == al::kLate && k >= 1 && k < written.size() && written_after[k - 1] != 0 &&
        written[k] < written_after[k - 1] + 1 + kDecideLatency + 2)
      b.fail("offset %d: LATE records %zu and %zu written at most %llu cycles apart, arms must be at least %d apart", offset,
             k - 1, k, static_cast<unsigned long long>(written[k] - written_after[k - 1] - 1), kDecideLatency + 2);
    if (r.status == al::kAborted) {
      if (!use_abort || !last) b.fail("offset %d: repetition %zu ABORTED", offset, k);
      else if (last_written < stop + 2 || last_written > stop + 3)
        b.fail("offset %d: ABORTED record written in cycle %llu, expected the cycle after the abort is applied (%llu)",
               offset, static_cast<unsigned long long>(last_written), static_cast<unsigned long long>(stop + 2));
    } else if (r.status != al::kLate) {
      b.fail("offset %d: repetition %zu ended %s, expected LATE", offset, k, record_name(r.status));
    } else if (last && use_abort && last_written >= stop + 4) {
      b.fail("offset %d: repetition %zu LATE in cycle %llu, decided after the abort applied in cycle %llu", offset, k,
             static_cast<unsigned long long>(last_written), static_cast<unsigned long long>(stop + 1));
    } else if (last && last_written > stop + 1 + kDecideLatency + 1) {
      b.fail("offset %d: LATE record of repetition %zu in cycle %llu, too late for an arm by the stop in cycle %llu", offset,
             k, static_cast<unsigned long long>(last_written), static_cast<unsigned long long>(stop));
    }
  }
  std::printf("  %s at push + %d: %s, buffer 0 free from cycle %llu (push + %llu)\n", how, offset, shown.c_str(),
              static_cast<unsigned long long>(released), static_cast<unsigned long long>(released - push_cycle));
  b.check_batch();
}

void test_repeat_stop_sweep(Bench& b) {
  fill_buffer(b, 0, 85);
  fill_buffer(b, 1, 86);
  for (bool use_abort : {false, true}) {
    for (int offset = kStopSweepFirst; offset < kStopSweepFirst + kStopSweepCount; offset++) {
      stop_sweep_run(b, use_abort, offset);
      if (use_abort) b.expect_write(reg::kTestCtrl, 0, false, "TEST_CTRL clear");
    }
  }
}

// Release of the repeated buffer behind FLUSHED records

// The flush write is swept from 48 cycles before to 3 cycles after the lane-bus cycle c31 that carries the last
// sample of repetition k, because its SENT record is bounded only by RECORD_LATENCY. The window reaches from a stop
// ahead of the next repetition's arm to a stop after that repetition's LATE record. The stop write follows two
// cycles after the flush write. STATUS is read in all other cycles from 40 cycles before the flush on.
constexpr int kReleaseFirst = -48;
constexpr int kReleaseLast = 3;
constexpr int kReleaseDense = -12;
constexpr int kReleaseLeadReads = 40;

enum class BufferProbe { kNone, kBefore, kAt };

struct ReleaseRun {
  bool valid = false;
  uint64_t flush = 0;       // data phase of the flush write
  uint64_t release_lo = 0;  // bounds on the release cycle that the reads leave
  uint64_t release_hi = 0;
  std::string order;     // records written from the first read on, in FIFO order
  bool issue_order = false;
};

char record_letter(int status) { return "SLAFUN"[std::min(std::max(status, 0), 5)]; }

// One entry into repeated-frame mode with a flush at c31 + offset of repetition k and a stop two cycles later
ReleaseRun release_run(Bench& b, int k, int offset, BufferProbe probe, uint64_t access_after_flush) {
  ReleaseRun run;

  // Repeat a blink at exactly its airtime, so that every repetition after a SENT one is LATE
  al::Desc d = base_desc();
  d.psdu_len = 0;
  uint64_t airtime = checked_airtime(b, d);
  std::vector<Expect> statuses;
  for (int j = 0; j <= k; j++) statuses.push_back(j % 2 ? Expect::kLate : Expect::kSent);
  Repeat r = start_repeat(b, d, airtime, distance_for(d, 40, 2, 11), statuses);
  if (r.base < 0) return run;

  // Queue three descriptors on buffer 1 behind it
  al::Desc q = base_desc();
  q.buffer = 1;
  for (int j = 0; j < 3; j++) {
    int id = push_held(b, q, b.now_time() + 400000 * 80);
    if (id >= 0) b.frame(id).expect = Expect::kFlushed;
  }

  uint64_t c31 = r.tail_cycle(b, k);
  uint64_t flush = static_cast<uint64_t>(static_cast<int64_t>(c31) + offset);
  uint64_t stop = flush + 2;
  uint64_t access_cycle = flush + access_after_flush;
  run.flush = flush;
  b.run_until(flush - kReleaseLeadReads);
  size_t drained = b.records().size();
  for (const Record& rec : b.records())
    if (rec.status == al::kFlushed) b.fail("FLUSHED record before the flush");

  // Read STATUS in every cycle around the flush and the stop until ACTIVE has fallen
  uint32_t access_data = 0xA5000000u | (static_cast<uint32_t>(k) << 16) | (static_cast<uint32_t>(offset) & 0xFFFF);
  std::vector<Beat> beats;
  bool ended = false;
  int after_end = 0;
  uint64_t give_up = stop + 3 * airtime / 80;
  b.stream(
      [&](Beat& beat) {
        uint64_t c = b.cycle();
        if (c + 1 == flush) beat = write_beat(reg::kCtrl, 2);
        else if (c + 1 == stop) beat = write_beat(reg::kTestCtrl, 0);
        else if (probe != BufferProbe::kNone && c == access_cycle) beat = write_beat(reg::kTxBuf0, access_data);
        else if ((ended && after_end >= 4) || c > give_up) return false;
        else beat = read_beat(reg::kStatus);
        return true;
      },
      [&](const Beat& beat, size_t) {
        beats.push_back(beat);
        if (beat.addr == reg::kStatus && beat.data_cycle > stop && !(beat.rdata & reg::kStatusTestActive)) ended = true;
        if (ended) after_end++;
      });

  // Sort the beats
  std::vector<SweepPoll> polls;
  const Beat* access = nullptr;
  for (const Beat& beat : beats) {
    if (beat.addr == reg::kStatus) {
      if (beat.error) b.fail("STATUS read in cycle %llu got ERROR", static_cast<unsigned long long>(beat.data_cycle));
      polls.push_back({beat.data_cycle, beat.rdata});
    } else if (beat.addr == reg::kCtrl || beat.addr == reg::kTestCtrl) {
      uint64_t planned = beat.addr == reg::kCtrl ? flush : stop;
      if (beat.error || beat.data_cycle != planned)
        b.fail("%s write in cycle %llu%s, planned for cycle %llu", beat.addr == reg::kCtrl ? "CTRL.FLUSH" : "TEST_CTRL",
               static_cast<unsigned long long>(beat.data_cycle), beat.error ? " got ERROR" : "",
               static_cast<unsigned long long>(planned));
    } else {
      access = &beat;
    }
  }
  if (!ended) {
    b.fail("k %d, flush at c31 %+d: TEST_ACTIVE still set in cycle %llu", k, offset, static_cast<unsigned long long>(give_up));
    return run;
  }

  // Bound each record's write cycle by the reads on either side of its step in the record count
  auto count_of = [](uint32_t v) { return static_cast<int>((v >> 4) & 15); };
  struct Written {
    uint64_t lo;
    uint64_t hi;
  };
  std::vector<Written> written;
  int first_count = count_of(polls.front().status);
  int count = first_count;
  for (size_t j = 1; j < polls.size(); j++) {
    int now = count_of(polls[j].status);
    if (now < count) {
      b.fail("record count fell from %d to %d in cycle %llu", count, now, static_cast<unsigned long long>(polls[j].cycle));
      return run;
    }
    for (; count < now; count++) written.push_back({polls[j - 1].cycle, polls[j].cycle - 1});
  }

  // Register the repetitions that the records show, then take the records
  int repetitions = static_cast<int>(drained) + count - 3;
  if (repetitions < k + 1) {
    b.fail("k %d, flush at c31 %+d: %d records, too few for %d repetitions and three FLUSHED", k, offset,
           static_cast<int>(drained) + count, k + 1);
    return run;
  }
  uint64_t t_r0 = al::t_r_at_time(b.frame(r.base).d);
  for (int j = k + 1; j < repetitions; j++)
    b.add_repetition(r.base, al::t_r_repetition(t_r0, static_cast<uint32_t>(airtime), static_cast<uint64_t>(j)),
                     Expect::kEither);
  b.drain_records();
  const std::vector<Record>& records = b.records();
  size_t window_from = drained + static_cast<size_t>(first_count);
  if (records.size() != window_from + written.size()) {
    b.fail("%zu records read back, the record count gave %zu", records.size(), window_from + written.size());
    return run;
  }

  // Check the FLUSHED cycles and the SENT bound, and find the last repetition record
  int flushed = 0;
  int last_repetition = -1;
  for (size_t j = 0; j < written.size(); j++) {
    const Record& rec = records[window_from + j];
    run.order += std::string(j ? " " : "") + record_letter(rec.status);
    if (rec.status == al::kFlushed) {
      uint64_t want = flush + 2 + static_cast<uint64_t>(flushed);
      if (written[j].lo > want || written[j].hi < want)
        b.fail("k %d, flush at c31 %+d: FLUSHED record %d written in cycles %llu to %llu, expected %llu", k, offset,
               flushed, static_cast<unsigned long long>(written[j].lo), static_cast<unsigned long long>(written[j].hi),
               static_cast<unsigned long long>(want));
      flushed++;
      continue;
    }
    // Allow the SENT record a cycle of delay for each FLUSHED record written ahead of it
    int repetition = static_cast<int>(window_from + j) - flushed;
    uint64_t readable_by = c31 + kRecordLatency + static_cast<uint64_t>(flushed);
    if (repetition == k && rec.status == al::kSent && written[j].lo + 1 > readable_by)
      b.fail("k %d, flush at c31 %+d: SENT record of repetition %d readable from cycle %llu at the earliest, last sample "
             "in cycle %llu, %d FLUSHED records ahead",
             k, offset, k, static_cast<unsigned long long>(written[j].lo + 1), static_cast<unsigned long long>(c31), flushed);
    last_repetition = static_cast<int>(j);
  }
  if (flushed != 3) b.fail("k %d, flush at c31 %+d: %d FLUSHED records, expected 3", k, offset, flushed);
  if (last_repetition < 0 || static_cast<int>(window_from) + last_repetition - flushed != repetitions - 1) {
    b.fail("k %d, flush at c31 %+d: the last repetition record was written before the first read", k, offset);
    return run;
  }
  const Record& last = records[window_from + static_cast<size_t>(last_repetition)];
  run.issue_order = run.order == "S F F F L" && repetitions == k + 2;

  // Release in the cycle of the last record, or in the cycle after the stop when nothing was left to finish
  const Written& at = written[static_cast<size_t>(last_repetition)];
  uint64_t release_lo = ~uint64_t{0};
  uint64_t release_hi = 0;
  for (uint64_t w = at.lo; w <= at.hi; w++) {
    uint64_t lo = w < stop ? stop + 1 : w;
    uint64_t hi = w <= stop ? stop + 1 : w;
    release_lo = std::min(release_lo, lo);
    release_hi = std::max(release_hi, hi);
  }
  run.release_lo = release_lo;
  run.release_hi = release_hi;

  // Check buffer ownership and ACTIVE in every read against the record cycles
  bool reported = false;
  uint64_t free_seen = 0;
  for (const SweepPoll& p : polls) {
    uint32_t want = p.status;
    auto set_bit = [&](uint32_t bit, bool value) { want = value ? want | bit : want & ~bit; };
    if (p.cycle <= flush + 4) set_bit(reg::kStatusBuf1, true);
    if (p.cycle >= flush + 5) set_bit(reg::kStatusBuf1, false);
    if (p.cycle <= release_lo) set_bit(reg::kStatusBuf0, true);
    if (p.cycle > release_hi) set_bit(reg::kStatusBuf0, false);
    if (p.cycle <= release_lo + 1) set_bit(reg::kStatusTestActive, true);
    if (p.cycle >= release_hi + 2) set_bit(reg::kStatusTestActive, false);
    if (free_seen && (p.status & reg::kStatusBuf0)) set_bit(reg::kStatusBuf0, false);
    if (!free_seen && !(p.status & reg::kStatusBuf0)) free_seen = p.cycle;
    if (want != p.status && !reported) {
      reported = true;
      b.fail("k %d, flush at c31 %+d (cycle %llu): STATUS read in cycle %llu gives 0x%08x, expected 0x%08x; the last "
             "repetition record (%s) was written in cycle %llu%s, so buffer 0 is released in cycle %llu%s",
             k, offset, static_cast<unsigned long long>(flush), static_cast<unsigned long long>(p.cycle), p.status, want,
             record_name(last.status), static_cast<unsigned long long>(at.lo),
             at.hi > at.lo ? (" or later up to " + std::to_string(at.hi)).c_str() : "",
             static_cast<unsigned long long>(release_lo),
             release_hi > release_lo ? (" to " + std::to_string(release_hi)).c_str() : "");
    }
  }

  // ACTIVE falls one cycle after the release is first seen, where the reads show both cycles
  auto poll_at = [&](uint64_t cycle) -> const SweepPoll* {
    for (const SweepPoll& p : polls)
      if (p.cycle == cycle) return &p;
    return nullptr;
  };
  const SweepPoll* seen_free = free_seen ? poll_at(free_seen) : nullptr;
  const SweepPoll* before_free = free_seen ? poll_at(free_seen - 1) : nullptr;
  const SweepPoll* after_free = free_seen ? poll_at(free_seen + 1) : nullptr;
  if (seen_free && before_free && after_free &&
      (!(seen_free->status & reg::kStatusTestActive) || (after_free->status & reg::kStatusTestActive)))
    b.fail("k %d, flush at c31 %+d: buffer 0 free from cycle %llu with STATUS 0x%08x then 0x%08x, ACTIVE must fall a cycle "
           "after the release is seen",
           k, offset, static_cast<unsigned long long>(free_seen), seen_free->status, after_free->status);

  // A buffer 0 write is refused while STATUS shows the buffer owned in its address phase or in its data phase
  if (probe != BufferProbe::kNone) {
    if (!access) {
      b.fail("buffer 0 write missing");
    } else {
      if (access->addr_cycle != access_cycle)
        b.fail("buffer 0 write with address phase in cycle %llu, planned for %llu",
               static_cast<unsigned long long>(access->addr_cycle), static_cast<unsigned long long>(access_cycle));
      bool owned = probe == BufferProbe::kBefore;
      if (access->error != owned)
        b.fail("k %d, flush at c31 %+d: buffer 0 write with address phase in cycle %llu got %s, expected %s for a "
               "release in cycle %llu",
               k, offset, static_cast<unsigned long long>(access->addr_cycle), access->error ? "ERROR" : "OKAY",
               owned ? "ERROR" : "OKAY", static_cast<unsigned long long>(access_cycle - (owned ? 0 : 1)));
      if (!access->error) mirror_write(b, 0, 0, access_data, 0xF);
    }
  }
  expect_errors(b, access && access->error ? reg::kErrBufOwned : 0, "buffer 0 write around the release");
  uint32_t ctrl = b.expect_read(reg::kTestCtrl, false, "TEST_CTRL after the stop");
  if (ctrl != 0) b.fail("TEST_CTRL reads 0x%08x after the stop, expected 0", ctrl);
  if (probe == BufferProbe::kNone) {
    uint32_t data = 0x5A000000u | (static_cast<uint32_t>(k) << 16) | (static_cast<uint32_t>(offset) & 0xFFFF);
    b.expect_write(reg::kTxBuf1, data, false, "buffer 1 write after the mode");
    mirror_write(b, 1, 0, data, 0xF);
  }
  settle(b);

  // Send a frame from the written buffer 0 once the mode has been left
  if (probe == BufferProbe::kAt) {
    al::Desc after = base_desc();
    after.psdu_len = 4;
    push_exact(b, after, distance_for(after, 12, 3, 5));
    settle(b);
  }
  run.valid = true;
  return run;
}

// Every flush cycle near the SENT record, and every fourth further out, or every cycle throughout
void release_sweep(Bench& b, int k, bool every, int& issue_points) {
  std::map<std::string, int> orders;
  for (int offset = kReleaseFirst; offset <= kReleaseLast; offset++) {
    if (!every && offset < kReleaseDense && (offset - kReleaseFirst) % 4 != 0) continue;
    int before = b.failures();
    ReleaseRun trace = release_run(b, k, offset, BufferProbe::kNone, 0);
    if (!trace.valid) continue;
    orders[trace.order]++;
    issue_points += trace.issue_order;
    uint64_t release_after_flush = trace.release_lo - trace.flush;
    if (trace.release_hi != trace.release_lo) {
      std::printf("  k %d, flush at c31 %+d: %s, release at flush + %llu to %llu, buffer 0 writes left out\n", k, offset,
                  trace.order.c_str(), static_cast<unsigned long long>(release_after_flush),
                  static_cast<unsigned long long>(trace.release_hi - trace.flush));
      continue;
    }

    // Write buffer 0 with the address phase in the release cycle, then in the cycle after it, in runs that must
    // repeat the first one cycle for cycle
    ReleaseRun refused = release_run(b, k, offset, BufferProbe::kBefore, release_after_flush);
    ReleaseRun taken = release_run(b, k, offset, BufferProbe::kAt, release_after_flush + 1);
    for (const ReleaseRun* again : {&refused, &taken}) {
      if (again->valid && (again->order != trace.order || again->release_lo - again->flush > release_after_flush ||
                           again->release_hi - again->flush < release_after_flush))
        b.fail("k %d, flush at c31 %+d: a later run gave %s with the release at flush + %llu to %llu, the first %s at "
               "flush + %llu",
               k, offset, again->order.c_str(), static_cast<unsigned long long>(again->release_lo - again->flush),
               static_cast<unsigned long long>(again->release_hi - again->flush), trace.order.c_str(),
               static_cast<unsigned long long>(release_after_flush));
    }
    std::printf("  k %d, flush at c31 %+d: %s, released at flush + %llu%s%s\n", k, offset, trace.order.c_str(),
                static_cast<unsigned long long>(release_after_flush), trace.issue_order ? ", the reported order" : "",
                b.failures() > before ? ", FAILED" : "");
  }
  for (const auto& [order, points] : orders) std::printf("  k %d: %s at %d flush cycles\n", k, order.c_str(), points);
}

void test_repeat_release_behind_flush(Bench& b) {
  fill_buffer(b, 0, 87);
  fill_buffer(b, 1, 88);
  int issue_points = 0;
  release_sweep(b, 0, true, issue_points);
  release_sweep(b, 2, false, issue_points);
  std::printf("  %d sweep points wrote SENT, three FLUSHED and a last LATE record in that order\n", issue_points);
  if (issue_points == 0) b.fail("no sweep point wrote SENT, three FLUSHED and a last LATE record in that order");
}

}  // namespace

std::vector<Test> mode_tests(const std::string& build) {
  (void)build;
  return {
      {"cw", test_cw, ""},
      {"pn", test_pn, ""},
      {"repeat_on_time", test_repeat_on_time, "design review row 12"},
      {"repeat_late", test_repeat_late, "design review row 12"},
      {"repeat_owned_buffer", test_repeat_owned_buffer, "design review row 4"},
      {"repeat_flush", test_repeat_flush, "design review row 11"},
      {"repeat_abort", test_repeat_abort, "design review row 11"},
      {"repeat_exit_armed", test_repeat_exit_armed, "design review rows 4 and 11"},
      {"repeat_interval", test_repeat_interval, "design review row 12"},
      {"repeat_stop_sweep", test_repeat_stop_sweep, "design review rows 4 and 11"},
      {"repeat_release_behind_flush", test_repeat_release_behind_flush, "design review rows 4 and 11"},
      {"reset_modes", test_reset_modes, "design review row 5"},
      {"reset_wait_push", test_reset_wait_push, "design review row 5"},
  };
}
