// Directed top-level tests

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

constexpr uint64_t kMask = al::kTimeMask;
constexpr uint64_t kTwoMicroseconds = 63898;  // 2 us in time units, rounded up

al::Desc base_desc() {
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

uint64_t frame_chip_count(const al::Desc& d) {
  auto s = al::section_chips(d);
  return s[0] + s[1] + s[2] + s[3];
}

int max_lead(const al::Desc& d) { return std::max({d.lead[0], d.lead[1], d.lead[2]}); }

void set_first(al::Desc& d, uint64_t t_first) {
  d.sched_time = (t_first + al::frame_span_units(d) - d.antd) & kMask;
}

uint64_t first_of(const al::Desc& d) { return al::t_first_from_t_r(d, al::t_r_at_time(d)); }

// Push an at-time frame on an idle transmitter, d units after its decision time
int push_exact(Bench& b, al::Desc d, int64_t distance) {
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
int64_t distance_for(const al::Desc& d, int extra_cycles, int lane, int phase) {
  return static_cast<int64_t>(al::kLeadFixed + max_lead(d) + extra_cycles) * 80 + 16 * lane + phase;
}

void fill_buffer(Bench& b, int buffer, uint32_t seed) {
  std::vector<uint8_t> bytes(1024);
  uint32_t x = seed;
  for (auto& v : bytes) {
    x = x * 1664525u + 1013904223u;
    v = static_cast<uint8_t>(x >> 24);
  }
  b.write_buffer(buffer, bytes);
}

void settle(Bench& b, uint64_t limit = 3000000) {
  b.wait_quiet(limit);
  b.check_batch();
}

// Tests

void test_modes(Bench& b) {
  fill_buffer(b, 0, 11);
  for (int sym = 0; sym < 3; sym++) {
    for (int burst = 0; burst < 2; burst++) {
      al::Desc d = base_desc();
      d.sym_len = sym;
      d.burst_mode = burst;
      d.psdu_len = sym == al::kSym512 ? 8 : 20;
      d.gain = 20 + 8 * sym + 20 * burst;
      d.shape = burst;
      std::printf("  symbol length code %d, burst mode %d\n", sym, burst);
      push_exact(b, d, distance_for(d, 3, sym + burst, 5 * sym + burst));
      settle(b);
    }
  }
}

void test_lanes_phases(Bench& b) {
  fill_buffer(b, 0, 12);
  std::vector<std::pair<int, int>> points;
  for (int phase = 0; phase < 16; phase++) points.push_back({phase % 5, phase});
  points.push_back({4, 15});
  points.push_back({0, 15});
  points.push_back({4, 0});
  points.push_back({3, 7});
  for (auto [lane, phase] : points) {
    al::Desc d = base_desc();
    d.psdu_len = 0;
    d.shape = phase & 1;
    std::printf("  lane %d phase %d\n", lane, phase);
    push_exact(b, d, distance_for(d, 2 + lane, lane, phase));
    settle(b);
  }
}

void test_antenna_delay(Bench& b) {
  fill_buffer(b, 0, 13);
  for (uint16_t antd : {uint16_t{0xFFFF}, uint16_t{0x1234}, uint16_t{1}}) {
    al::Desc d = base_desc();
    d.antd = antd;
    std::printf("  antenna delay 0x%04x\n", antd);
    push_exact(b, d, distance_for(d, 17, 2, 9));
    settle(b);
  }
}

void test_immediate(Bench& b) {
  fill_buffer(b, 0, 14);
  fill_buffer(b, 1, 15);

  // Idle transmitter, so T_dec is known
  for (int variant = 0; variant < 3; variant++) {
    al::Desc d = base_desc();
    d.timing = al::kImmediate;
    d.antd = 0x4321;
    d.lead = {static_cast<uint16_t>(10 * variant), static_cast<uint16_t>(300 * variant), 7};
    std::printf("  immediate on an idle transmitter, leads %d %d %d\n", d.lead[0], d.lead[1], d.lead[2]);
    b.push(d);
    settle(b);
  }

  // Queued behind an at-time frame, with its lo_en lead partly covered
  al::Desc first = base_desc();
  first.lag = {40, 40, 2000};
  push_exact(b, first, distance_for(first, 10, 1, 3));
  al::Desc second = base_desc();
  second.timing = al::kImmediate;
  second.buffer = 1;
  second.lead = {30, 200, 3000};
  std::printf("  immediate queued behind a frame on the air\n");
  b.push(second);
  settle(b);
}

void test_time_wrap(Bench& b) {
  fill_buffer(b, 0, 16);
  al::Desc d = base_desc();
  d.psdu_len = 30;
  uint64_t span_units = frame_chip_count(d) * 64;

  // Put the wrap in the PHR: load a time just short of 2^40
  uint64_t start = ((uint64_t{1} << 40) - span_units / 2 - 400 * 80) & ~uint64_t{0xF};
  b.load_time(start, true);
  std::printf("  at-time frame over the wrap, time loaded to 0x%010llx\n", static_cast<unsigned long long>(start));
  int id = push_exact(b, d, distance_for(d, 60, 4, 15));
  uint64_t t_first = first_of(b.frame(id).d);
  uint64_t t_last = (t_first + span_units - 64) & kMask;
  std::printf("  first chip at 0x%010llx, last chip at 0x%010llx\n", static_cast<unsigned long long>(t_first),
              static_cast<unsigned long long>(t_last));
  if (t_last > t_first) b.fail("frame does not cross the wrap");
  settle(b);

  b.load_time((uint64_t{1} << 40) - 200 * 80 + 48, true);
  al::Desc imm = base_desc();
  imm.timing = al::kImmediate;
  std::printf("  immediate frame starting across the wrap, time not a multiple of 80\n");
  b.push(imm);
  settle(b);
}

void test_late(Bench& b) {
  fill_buffer(b, 0, 17);
  fill_buffer(b, 1, 18);
  al::Desc d = base_desc();

  std::printf("  too soon by 5000 units\n");
  int id = push_exact(b, d, distance_for(d, 0, 0, 0) - 5000);
  b.frame(id).expect = Expect::kLate;
  settle(b);

  std::printf("  in the past\n");
  id = push_exact(b, d, -80000);
  b.frame(id).expect = Expect::kLate;
  settle(b);

  // Two late frames in a row, then one on time
  std::printf("  late, late, on time, records in order\n");
  id = push_exact(b, d, -16);
  b.frame(id).expect = Expect::kLate;
  al::Desc past = d;
  set_first(past, (b.now_time() - 1000000) & kMask);
  b.frame(b.push(past)).expect = Expect::kLate;
  al::Desc later = d;
  later.buffer = 1;
  set_first(later, (b.now_time() + 3000 * 80) & kMask);
  b.push(later);
  settle(b);

  std::printf("  design review row 1: late frame behind a frame on the air\n");
  al::Desc on_air = base_desc();
  on_air.psdu_len = 40;
  int a = push_exact(b, on_air, distance_for(on_air, 20, 2, 2));
  uint64_t end_a = first_of(b.frame(a).d) + frame_chip_count(on_air) * 64;
  al::Desc behind = base_desc();
  behind.buffer = 1;
  set_first(behind, (b.now_time() - 500 * 80) & kMask);
  b.frame(b.push(behind)).expect = Expect::kLate;
  al::Desc after = base_desc();
  after.buffer = 1;
  set_first(after, (end_a + 2000 * 80) & kMask);
  b.push(after);
  settle(b);
}

void test_late_boundary(Bench& b) {
  fill_buffer(b, 0, 19);
  for (int variant = 0; variant < 2; variant++) {
    al::Desc d = base_desc();
    if (variant == 1) d.lead = {10, 300, 50};
    else d.lead = {0, 0, 0};
    int64_t boundary = static_cast<int64_t>(al::kLeadFixed + max_lead(d)) * 80;
    for (int64_t delta : {int64_t{-1}, int64_t{0}, int64_t{1}}) {
      std::printf("  leads %d %d %d, d = (LEAD_FIXED+N)*80 %+lld\n", d.lead[0], d.lead[1], d.lead[2],
                  static_cast<long long>(delta));
      int id = push_exact(b, d, boundary + delta);
      b.frame(id).expect = delta < 0 ? Expect::kLate : Expect::kSent;
      settle(b);
    }
  }
}

void back_to_back(Bench& b, uint16_t lo_lead, uint16_t lo_lag, int sym_len) {
  fill_buffer(b, 0, 20);
  fill_buffer(b, 1, 21);
  al::Desc a = base_desc();
  a.sym_len = sym_len;
  a.burst_mode = al::kPrf62;
  a.psdu_len = sym_len == al::kSym512 ? 2 : 10;
  a.shape = 0;
  a.gain = 40;
  a.lead = {20, 10, lo_lead};
  a.lag = {5, 5, lo_lag};
  int id = push_exact(b, a, distance_for(a, 5, 3, 6));
  int seq = b.seq_next();

  // Last pulse of the first frame, from the model
  std::vector<int8_t> chips = al::frame_chips(b.frame(id).d, b.frame(id).txbuf.data(), static_cast<uint8_t>(seq));
  size_t last = chips.size();
  while (last > 0 && chips[last - 1] == 0) last--;
  uint64_t t_last = first_of(b.frame(id).d) + 64 * (last - 1);

  al::Desc n = base_desc();
  n.buffer = 1;
  n.sym_len = al::kSym32;
  n.burst_mode = al::kPrf124;
  n.shape = 1;
  n.gain = 63;
  n.antd = 77;
  n.lead = {20, 10, lo_lead};
  n.lag = {5, 5, 30};
  set_first(n, (t_last + kTwoMicroseconds + 5) & kMask);
  std::printf("  second frame 2 us after the last pulse of an L=%d frame (%zu zero chips at its end), lo_en lead %d, lag %d\n",
              sym_len == al::kSym512 ? 512 : 128, chips.size() - last, lo_lead, lo_lag);
  b.frame(b.push(n)).expect = Expect::kSent;
  settle(b);
}

void test_back_to_back(Bench& b) { back_to_back(b, 1000, 900, al::kSym128); }

void test_back_to_back_long_lead(Bench& b) {
  back_to_back(b, 2000, 2500, al::kSym128);
  back_to_back(b, 2000, 2500, al::kSym512);
}

void test_abort_in_lead(Bench& b) {
  fill_buffer(b, 0, 22);
  al::Desc a = base_desc();
  a.lead = {10, 20, 4000};
  a.lag = {3, 3, 300};
  int id = push_exact(b, a, distance_for(a, 500, 0, 0));
  uint64_t c_dec = b.frame(id).push_cycle + kArmLatency + kDecideLatency;
  uint64_t c0 = c_dec + al::kLeadFixed + 4000 + 500;
  uint64_t lo_rise = c0 - 4000;
  uint64_t abort_at = lo_rise + 1000;

  al::Desc q = a;
  set_first(q, b.time_at(abort_at + 200));
  b.frame(b.push(q)).expect = Expect::kLate;
  b.frame(id).expect = Expect::kAborted;
  b.run_until(abort_at - 2);
  std::printf("  abort %llu cycles into a 4000-cycle lo_en lead, queued frame 200 cycles away\n",
              static_cast<unsigned long long>(abort_at - lo_rise));
  b.abort();
  if (b.abort_cycle() != abort_at) b.fail("abort applied in cycle %llu, planned %llu",
                                          static_cast<unsigned long long>(b.abort_cycle()),
                                          static_cast<unsigned long long>(abort_at));
  settle(b);
}

void test_queue_full_and_invalid(Bench& b) {
  fill_buffer(b, 0, 23);
  al::Desc a = base_desc();
  a.psdu_len = 60;
  push_exact(b, a, distance_for(a, 4, 1, 1));
  for (int k = 0; k < 4; k++) {
    al::Desc past = base_desc();
    set_first(past, (b.now_time() - 200000) & kMask);
    b.frame(b.push(past)).expect = Expect::kLate;
  }
  b.idle(10);
  uint32_t count = b.expect_read(reg::kQueueStatus, false, "QUEUE_STATUS") & 7;
  if (count != 4) b.fail("queue holds %u descriptors, expected 4", count);
  std::printf("  push to a full queue\n");
  b.push(base_desc(), true);
  uint32_t err = b.expect_read(reg::kError, false, "ERROR");
  if (!(err & reg::kErrPushFull) || (err & reg::kErrPushInvalid)) b.fail("ERROR 0x%02x after a full push", err);
  count = b.expect_read(reg::kQueueStatus, false, "QUEUE_STATUS") & 7;
  if (count != 4) b.fail("queue holds %u descriptors after a refused push, expected 4", count);
  b.expect_write(reg::kError, 0x7F, false, "ERROR clear");
  settle(b);

  // Every invalid field, one at a time
  std::vector<std::pair<const char*, std::function<void(al::Desc&)>>> cases = {
      {"slot timing", [](al::Desc& d) { d.timing = 2; }},
      {"timing 3", [](al::Desc& d) { d.timing = 3; }},
      {"PSDU length 1", [](al::Desc& d) { d.psdu_len = 1; }},
      {"PSDU length 4 with header", [](al::Desc& d) { d.psdu_len = 4; d.auto_hdr = true; }},
      {"PSDU length 1 with header", [](al::Desc& d) { d.psdu_len = 1; d.auto_hdr = true; }},
      {"symbol length code 3", [](al::Desc& d) { d.sym_len = 3; }},
      {"code index 18", [](al::Desc& d) { d.code_index = 18; }},
      {"code index 31", [](al::Desc& d) { d.code_index = 31; }},
      {"SFD 0", [](al::Desc& d) { d.sfd = 0; }},
      {"preamble 15", [](al::Desc& d) { d.preamble_len = 15; }},
      {"preamble 1025", [](al::Desc& d) { d.preamble_len = 1025; }},
      {"STS before PHR", [](al::Desc& d) { d.sts_mode = 1; }},
      {"STS after payload", [](al::Desc& d) { d.sts_mode = 2; }},
      {"scrambler 0", [](al::Desc& d) { d.scr_seed = 0; }},
  };
  for (auto& [what, change] : cases) {
    al::Desc d = base_desc();
    set_first(d, b.now_time() + 100000);
    change(d);
    std::printf("  invalid push: %s\n", what);
    if (al::desc_valid(d)) b.fail("the model accepts the invalid case '%s'", what);
    b.push(d, true);
    err = b.expect_read(reg::kError, false, "ERROR");
    if (err != reg::kErrPushInvalid) b.fail("%s: ERROR 0x%02x, expected PUSH_INVALID alone", what, err);
    count = b.expect_read(reg::kQueueStatus, false, "QUEUE_STATUS") & 7;
    if (count != 0) b.fail("%s: queue holds %u after a refused push", what, count);
    b.expect_write(reg::kError, 0x7F, false, "ERROR clear");
  }
  settle(b);
}

void test_owned_buffer(Bench& b) {
  fill_buffer(b, 0, 24);
  fill_buffer(b, 1, 25);
  al::Desc a = base_desc();
  a.psdu_len = 30;
  push_exact(b, a, distance_for(a, 300, 0, 0));
  uint32_t st = b.status();
  if (!(st & reg::kStatusBuf0) || (st & reg::kStatusBuf1)) b.fail("STATUS 0x%08x, expected buffer 0 owned alone", st);

  std::printf("  host accesses to the owned buffer\n");
  uint32_t value = b.expect_read(reg::kTxBuf0 + 8, true, "owned read");
  if (value != 0) b.fail("owned buffer read returned 0x%08x, expected 0", value);
  b.expect_write(reg::kTxBuf0 + 8, 0xDEADBEEF, true, "owned write");
  if (b.write(reg::kTxBuf0 + 13, 0xFF, 0)) b.fail("owned byte write got OKAY");
  if (b.write(reg::kTxBuf0 + 0x3FE, 0xFFFF, 1)) b.fail("owned halfword write got OKAY");
  uint32_t err = b.expect_read(reg::kError, false, "ERROR");
  if (err != reg::kErrBufOwned) b.fail("ERROR 0x%02x, expected BUF_OWNED alone", err);
  b.expect_write(reg::kError, 0x7F, false, "ERROR clear");

  // The other buffer stays open
  std::printf("  the free buffer while the other is owned\n");
  b.expect_write(reg::kTxBuf1 + 4, 0x01020304, false, "free buffer write");
  value = b.expect_read(reg::kTxBuf1 + 4, false, "free buffer read");
  if (value != 0x01020304) b.fail("free buffer reads 0x%08x", value);
  for (int j = 0; j < 4; j++) b.mirror()[1024 + 4 + static_cast<size_t>(j)] = static_cast<uint8_t>(4 - j);
  settle(b);

  // Owned writes had no effect
  for (uint32_t off : {8u, 12u, 0x3FCu}) {
    uint32_t want = 0;
    for (int j = 0; j < 4; j++) want |= static_cast<uint32_t>(b.mirror()[off + static_cast<uint32_t>(j)]) << (8 * j);
    value = b.expect_read(reg::kTxBuf0 + off, false, "released buffer read");
    if (value != want) b.fail("buffer 0 word 0x%03x reads 0x%08x after owned writes, expected 0x%08x", off, value, want);
  }

  // Bad accesses
  std::printf("  unmapped, unaligned, oversized and narrow register accesses\n");
  b.expect_read(0x040, true, "slot timer range");
  b.expect_read(0x060, true, "test mode range");
  b.expect_read(0x7FC, true, "unmapped register");
  b.expect_read(0x002, true, "unaligned word");
  if (b.write(reg::kSeqNext, 0x33, 0)) b.fail("byte write to a register got OKAY");
  std::vector<Beat> big(1);
  big[0].addr = reg::kId;
  big[0].size = 3;
  b.transfer(big);
  if (!big[0].error) b.fail("HSIZE 3 read got OKAY");
  err = b.expect_read(reg::kError, false, "ERROR");
  if (err != reg::kErrBadAccess) b.fail("ERROR 0x%02x, expected BAD_ACCESS alone", err);
  uint32_t seq = b.expect_read(reg::kSeqNext, false, "SEQ_NEXT");
  if (seq != static_cast<uint32_t>(b.seq_next())) b.fail("SEQ_NEXT 0x%02x changed by a refused write", seq);
  b.expect_write(reg::kError, 0x7F, false, "ERROR clear");
}

void test_time_load_busy(Bench& b) {
  fill_buffer(b, 0, 26);
  al::Desc a = base_desc();
  a.psdu_len = 20;
  push_exact(b, a, distance_for(a, 100, 2, 11));
  b.idle(400);
  std::printf("  time load while a frame is armed\n");
  b.load_time(0x12345670, false);
  uint32_t err = b.expect_read(reg::kError, false, "ERROR");
  if (err != reg::kErrTimeLoadBusy) b.fail("ERROR 0x%02x, expected TIME_LOAD_BUSY alone", err);
  b.expect_write(reg::kError, 0x7F, false, "ERROR clear");
  settle(b);
}

void test_abort_mid_frame(Bench& b) {
  fill_buffer(b, 0, 27);
  fill_buffer(b, 1, 28);
  for (int where = 0; where < 3; where++) {
    al::Desc a = base_desc();
    a.psdu_len = 40;
    a.lag = {7, 0, 100};
    int id = push_exact(b, a, distance_for(a, 30, where, 4 * where));
    uint64_t c0 = b.frame(id).push_cycle + kArmLatency + kDecideLatency + al::kLeadFixed + max_lead(a) + 30;
    auto sec = al::section_chips(a);
    uint64_t offset = where == 0 ? 1000 : where == 1 ? (sec[0] + sec[1]) * 4 / 5 + 1 : (sec[0] + sec[1] + sec[2]) * 4 / 5 + 500;
    b.frame(id).expect = Expect::kAborted;

    // A queued frame survives the abort
    al::Desc next = base_desc();
    next.buffer = 1;
    set_first(next, b.time_at(c0 + offset + 600));
    int kept = b.push(next);
    b.frame(kept).expect = Expect::kSent;
    std::printf("  abort %llu cycles into the frame, queued frame kept\n", static_cast<unsigned long long>(offset));
    b.run_until(c0 + offset - 1);
    b.abort();
    settle(b);
  }
}

void test_abort_overlap(Bench& b) {
  fill_buffer(b, 0, 29);
  fill_buffer(b, 1, 30);
  al::Desc a = base_desc();
  a.psdu_len = 10;
  int id = push_exact(b, a, distance_for(a, 10, 2, 7));
  uint64_t c0 = b.frame(id).push_cycle + kArmLatency + kDecideLatency + al::kLeadFixed + max_lead(a) + 10;
  uint64_t c_last = c0 + (4 * (frame_chip_count(a) - 1) + 2) / 5;

  al::Desc n = base_desc();
  n.buffer = 1;
  set_first(n, (first_of(b.frame(id).d) + frame_chip_count(a) * 64 + kTwoMicroseconds) & kMask);
  int second = b.push(n);
  b.frame(id).expect = Expect::kAborted;
  b.frame(second).expect = Expect::kAborted;

  // A third frame, far enough out to start after the abort hold
  al::Desc third = base_desc();
  third.buffer = 1;
  set_first(third, (first_of(n) + 5000 * 80) & kMask);
  int kept = b.push(third);
  b.frame(kept).expect = Expect::kSent;

  std::printf("  design review row 2: abort with the tail of one frame and the next armed\n");
  b.run_until(c_last - 15);
  b.abort();
  settle(b);
}

void test_flush(Bench& b) {
  fill_buffer(b, 0, 31);
  fill_buffer(b, 1, 32);
  al::Desc a = base_desc();
  a.psdu_len = 40;
  int id = push_exact(b, a, distance_for(a, 20, 1, 1));
  b.frame(id).expect = Expect::kSent;
  for (int k = 0; k < 2; k++) {
    al::Desc q = base_desc();
    q.buffer = 1;
    set_first(q, (first_of(b.frame(id).d) + 10000000 + 1000000 * static_cast<uint64_t>(k)) & kMask);
    b.frame(b.push(q)).expect = Expect::kFlushed;
  }
  b.idle(2000);
  std::printf("  flush with one frame on the air and two queued\n");
  b.flush();
  b.idle(4);
  uint32_t st = b.status();
  if (st & reg::kStatusBuf1) b.fail("buffer 1 still owned after the flush (STATUS 0x%08x)", st);
  if (((st >> 1) & 7) != 0) b.fail("queue count %u after the flush", (st >> 1) & 7);
  b.expect_write(reg::kTxBuf1 + 16, 0xCAFEF00D, false, "write to the flushed buffer");
  for (int j = 0; j < 4; j++) b.mirror()[1024 + 16 + static_cast<size_t>(j)] = static_cast<uint8_t>(0xCAFEF00Du >> (8 * j));
  settle(b);
}

void test_psdu_shapes(Bench& b) {
  fill_buffer(b, 0, 33);
  fill_buffer(b, 1, 34);
  b.set_seq_next(254);
  struct Case {
    const char* what;
    int psdu;
    bool hdr;
  };
  std::vector<Case> cases = {{"PHR-only blink", 0, false}, {"PSDU 42, final RS block of one symbol", 42, false},
                             {"FCS only", 2, false},       {"header and FCS only", 5, true},
                             {"header, 42 bytes", 42, true}, {"header, 100 bytes", 100, true}};
  int buffer = 0;
  for (const auto& c : cases) {
    al::Desc d = base_desc();
    d.psdu_len = c.psdu;
    d.auto_hdr = c.hdr;
    d.buffer = buffer;
    buffer ^= 1;
    std::printf("  %s\n", c.what);
    push_exact(b, d, distance_for(d, 40, 3, 14));
    settle(b);
  }

  // Queued frames carry consecutive sequence numbers
  std::printf("  three queued frames with headers across the sequence wrap\n");
  b.set_seq_next(255);
  al::Desc d = base_desc();
  d.auto_hdr = true;
  d.psdu_len = 9;
  int id = push_exact(b, d, distance_for(d, 10, 0, 1));
  uint64_t t = first_of(b.frame(id).d);
  for (int k = 0; k < 2; k++) {
    t += frame_chip_count(d) * 64 + 4000 * 80 + 16 * static_cast<uint64_t>(k);
    al::Desc q = d;
    q.buffer = k & 1;
    set_first(q, t & kMask);
    b.push(q);
  }
  settle(b);
}

void test_code_index(Bench& b) {
  fill_buffer(b, 0, 35);
  const uint8_t sfds[] = {0x01, 0xFF, 0xA5, 0x80, 0x5A, 0x0F};
  for (int group = 0; group < 6; group++) {
    al::Desc d = base_desc();
    d.psdu_len = 0;
    d.code_index = 3 * group;
    d.sfd = sfds[group];
    std::printf("  code indices %d to %d, SFD 0x%02x\n", 3 * group, 3 * group + 2, d.sfd);
    int id = push_exact(b, d, distance_for(d, 5, group % 5, group));
    uint64_t t = first_of(b.frame(id).d);
    for (int k = 1; k < 3; k++) {
      t += frame_chip_count(d) * 64 + 1000 * 80 + 16 * static_cast<uint64_t>(k) + 3;
      al::Desc q = d;
      q.code_index = 3 * group + k;
      q.auto_hdr = k == 2;
      q.psdu_len = k == 2 ? 6 : 0;
      set_first(q, t & kMask);
      b.push(q);
    }
    settle(b);
  }
}

void test_long_payloads(Bench& b) {
  fill_buffer(b, 0, 37);
  fill_buffer(b, 1, 38);
  struct Case {
    const char* what;
    int psdu;
    int sym_len;
    int burst;
  };
  std::vector<Case> cases = {{"PSDU 330, 128-chip symbols", 330, al::kSym128, al::kPrf124},
                             {"PSDU 1023 with header, 512-chip symbols", 1023, al::kSym512, al::kPrf62}};
  int buffer = 0;
  for (const auto& c : cases) {
    al::Desc d = base_desc();
    d.psdu_len = c.psdu;
    d.auto_hdr = c.psdu == 1023;
    d.sym_len = c.sym_len;
    d.burst_mode = c.burst;
    d.buffer = buffer;
    buffer ^= 1;
    std::printf("  %s\n", c.what);
    push_exact(b, d, distance_for(d, 40, 2, 9));
    settle(b, 5000000);
  }
}

void test_preamble_lengths(Bench& b) {
  fill_buffer(b, 0, 36);
  for (int r : {16, 1024}) {
    al::Desc d = base_desc();
    d.preamble_len = r;
    d.psdu_len = 3;
    std::printf("  preamble of %d symbols\n", r);
    push_exact(b, d, distance_for(d, 9, 1, 8));
    settle(b, 5000000);
  }
}

void test_afe(Bench& b) {
  fill_buffer(b, 0, 37);
  al::Desc d = base_desc();
  d.psdu_len = 0;
  d.lead = {0, 4095, 300};
  d.lag = {0, 4095, 0};
  std::printf("  leads 0, 4095, 300 and lags 0, 4095, 0\n");
  push_exact(b, d, distance_for(d, 3, 4, 2));
  settle(b);

  // Windows that touch and overlap
  std::printf("  merged windows of two frames\n");
  al::Desc a = base_desc();
  a.psdu_len = 0;
  a.lead = {100, 2000, 4095};
  a.lag = {4095, 0, 4095};
  int id = push_exact(b, a, distance_for(a, 3, 0, 0));
  uint64_t t_end = first_of(b.frame(id).d) + frame_chip_count(a) * 64;
  al::Desc n = a;
  n.lead = {50, 1500, 4095};
  n.lag = {0, 4095, 1};
  set_first(n, (t_end + 3000 * 80 + 32) & kMask);
  b.push(n);
  settle(b);
}

void test_reset(Bench& b) {
  fill_buffer(b, 0, 38);
  al::Desc a = base_desc();
  a.psdu_len = 30;
  a.lag = {50, 50, 50};
  int id = push_exact(b, a, distance_for(a, 10, 1, 5));
  uint64_t c0 = b.frame(id).push_cycle + kArmLatency + kDecideLatency + al::kLeadFixed + max_lead(a) + 10;
  b.run_until(c0 + 3000);

  std::printf("  design review row 5: reset in mid-frame, write in the last reset cycle, read in the first after\n");
  std::vector<Beat> beats(2);
  beats[0].addr = reg::kSeqNext;
  beats[0].write = true;
  beats[0].wdata = 0x5A;
  beats[1].addr = reg::kSeqNext;
  b.reset_with_transfers(6, beats);
  if (beats[0].error) b.fail("write held over reset got ERROR");
  if (beats[1].error || beats[1].rdata != 0x5A) b.fail("SEQ_NEXT read in the first cycle after reset gives 0x%02x", beats[1].rdata);
  if (beats[0].data_cycle < b.reset_end()) b.fail("held write completed inside reset");
  b.assume_seq_next(0x5A);
  b.check_batch();
  uint32_t st = b.status();
  if (st != 0) b.fail("STATUS 0x%08x after reset, expected 0", st);
  uint32_t rec = b.expect_read(reg::kRecStatus, false, "REC_STATUS");
  if (rec & 1) b.fail("a record survived reset");

  // A frame after reset takes the held sequence number
  al::Desc h = base_desc();
  h.auto_hdr = true;
  push_exact(b, h, distance_for(h, 10, 3, 3));
  settle(b);

  // A push held over reset acts on the reset staging registers
  std::printf("  DESC_PUSH in the last reset cycle\n");
  std::vector<Beat> push(2);
  push[0].addr = reg::kDescPush;
  push[0].write = true;
  push[0].wdata = 1;
  push[1].addr = reg::kError;
  b.reset_with_transfers(4, push);
  if (!push[0].error) b.fail("push held over reset of reset staging values got OKAY");
  if (push[1].rdata != reg::kErrPushInvalid) b.fail("ERROR 0x%02x after the held push", push[1].rdata);
  b.check_batch();
}

void test_sqnr_frame(Bench& b, const std::string& dump) {
  fill_buffer(b, 0, 39);
  al::Desc d = base_desc();
  d.sym_len = al::kSym128;
  d.psdu_len = 106;  // 142 data and 24 parity symbols, 1002 data symbols with the tail
  d.gain = 63;
  d.preamble_len = 64;
  std::printf("  1002-symbol payload at gain 63\n");
  int id = push_exact(b, d, distance_for(d, 7, 2, 13));
  b.dump_frame(id, dump);
  settle(b);
}

void test_bus(Bench& b) {
  std::printf("  ID, VERSION and reset values\n");
  if (b.expect_read(reg::kId, false, "ID") != 0x414C5558) b.fail("ID reads wrong");
  if (b.expect_read(reg::kVersion, false, "VERSION") != 0x00010000) b.fail("VERSION reads wrong");
  for (uint32_t r : {reg::kStatus, reg::kIrqStatus, reg::kError, reg::kQueueStatus, reg::kRecStatus, reg::kDTiming})
    if (b.expect_read(r, false, "reset value") != 0) b.fail("register 0x%03x not 0 after reset", r);
  for (uint8_t size : {uint8_t{0}, uint8_t{1}}) {
    bool error = false;
    uint32_t v = b.read(reg::kId, &error, size);
    if (error || v != 0x414C5558) b.fail("ID read of size %d gives 0x%08x", size, v);
  }

  std::printf("  design review row 9: write burst then read burst on one buffer, with BUSY beats\n");
  for (int buffer = 0; buffer < 2; buffer++) {
    uint32_t base = buffer ? reg::kTxBuf1 : reg::kTxBuf0;
    std::vector<Beat> beats;
    for (int k = 0; k < 16; k++) {
      Beat w;
      w.trans = k == 0 ? kNonSeq : kSeq;
      w.write = true;
      w.addr = base + 0x40 + 4 * static_cast<uint32_t>(k);
      w.wdata = 0x11111111u * static_cast<uint32_t>(k + 1) + static_cast<uint32_t>(buffer);
      beats.push_back(w);
      if (k == 5) {
        Beat busy = w;
        busy.trans = kBusy;
        busy.addr += 4;
        busy.write = true;
        beats.push_back(busy);
      }
    }
    for (int k = 0; k < 16; k++) {
      Beat r;
      r.trans = k == 0 ? kNonSeq : kSeq;
      r.addr = base + 0x40 + 4 * static_cast<uint32_t>(k);
      beats.push_back(r);
    }
    b.transfer(beats);
    size_t reads = beats.size() - 16;

    // Only the read that meets the last write's data phase waits
    for (size_t k = 0; k < beats.size(); k++) {
      int want = k == reads ? 1 : 0;
      if (beats[k].waits != want)
        b.fail("buffer %d burst beat %zu at 0x%03x took %d wait states, expected %d", buffer, k, beats[k].addr,
               beats[k].waits, want);
    }
    for (int k = 0; k < 16; k++) {
      const Beat& r = beats[reads + static_cast<size_t>(k)];
      uint32_t want = 0x11111111u * static_cast<uint32_t>(k + 1) + static_cast<uint32_t>(buffer);
      if (r.error || r.rdata != want) b.fail("buffer %d burst read word %d: 0x%08x, expected 0x%08x", buffer, k, r.rdata, want);
      for (int j = 0; j < 4; j++)
        b.mirror()[1024 * static_cast<size_t>(buffer) + 0x40 + 4 * static_cast<size_t>(k) + static_cast<size_t>(j)] =
            static_cast<uint8_t>(want >> (8 * j));
    }
  }

  // Alternating write and read, each read meeting a write's data phase
  std::printf("  interleaved single writes and reads, every HSIZE\n");
  std::vector<Beat> mix;
  for (int k = 0; k < 12; k++) {
    Beat w;
    w.write = true;
    w.size = static_cast<uint8_t>(k % 3);
    uint32_t offset = 0x100 + 4 * static_cast<uint32_t>(k) + (w.size == 0 ? static_cast<uint32_t>(k % 4) : w.size == 1 ? 2u * static_cast<uint32_t>(k % 2) : 0u);
    w.addr = reg::kTxBuf0 + offset;
    uint32_t value = 0xA0B0C0D0u ^ static_cast<uint32_t>(k * 0x01010101);
    w.wdata = value;
    mix.push_back(w);
    Beat r;
    r.addr = reg::kTxBuf0 + (offset & ~3u);
    r.size = 2;
    mix.push_back(r);
  }
  b.transfer(mix);
  for (int k = 0; k < 12; k++) {
    const Beat& w = mix[2 * static_cast<size_t>(k)];
    const Beat& r = mix[2 * static_cast<size_t>(k) + 1];
    uint32_t offset = w.addr - reg::kTxBuf0;
    int bytes = 1 << w.size;
    for (int j = 0; j < bytes; j++) {
      uint32_t lane = (offset & 3) + static_cast<uint32_t>(j);
      b.mirror()[(offset & ~3u) + lane] = static_cast<uint8_t>(w.wdata >> (8 * lane));
    }
    uint32_t want = 0;
    for (int j = 0; j < 4; j++) want |= static_cast<uint32_t>(b.mirror()[(offset & ~3u) + static_cast<uint32_t>(j)]) << (8 * j);
    if (w.error || r.error || r.rdata != want)
      b.fail("size %d write at 0x%03x then read: 0x%08x, expected 0x%08x", w.size, w.addr, r.rdata, want);
    if (w.size == 2 && (w.waits != 0 || r.waits != 1))
      b.fail("word write then read on one buffer took %d and %d wait states, expected 0 and 1", w.waits, r.waits);
  }

  // A read of the other buffer does not wait for a write
  std::vector<Beat> cross(2);
  cross[0].addr = reg::kTxBuf0 + 0x200;
  cross[0].write = true;
  cross[0].wdata = 0x5555AAAA;
  cross[1].addr = reg::kTxBuf1 + 0x200;
  b.transfer(cross);
  for (int j = 0; j < 4; j++) b.mirror()[0x200 + static_cast<size_t>(j)] = static_cast<uint8_t>(0x5555AAAAu >> (8 * j));
  if (cross[0].waits != 0 || cross[1].waits != 0)
    b.fail("write to buffer 0 then read of buffer 1 took %d and %d wait states, expected 0 and 0", cross[0].waits,
           cross[1].waits);

  // Sub-word reads of a buffer
  for (uint32_t off : {0x101u, 0x102u, 0x107u}) {
    bool error = false;
    uint32_t v = b.read(reg::kTxBuf0 + off, &error, 0);
    uint32_t lane = off & 3;
    if (error || ((v >> (8 * lane)) & 0xFF) != b.mirror()[off]) b.fail("byte read at 0x%03x gives 0x%08x", off, v);
  }

  // The other slave stalls and takes transfers of its own
  std::printf("  traffic with another slave inserting wait states\n");
  b.set_other_slave_waits(0.4);
  for (int k = 0; k < 30; k++) {
    std::vector<Beat> beats(3);
    beats[0].sel = false;
    beats[0].addr = 0x123;
    beats[1].addr = reg::kSeqNext;
    beats[1].write = true;
    beats[1].wdata = static_cast<uint32_t>(k);
    beats[2].addr = reg::kSeqNext;
    b.transfer(beats);
    if (beats[2].rdata != static_cast<uint32_t>(k)) b.fail("SEQ_NEXT reads 0x%02x, expected 0x%02x", beats[2].rdata, k);
  }
  b.set_other_slave_waits(0.0);
  b.set_seq_next(0);
}

void test_irq(Bench& b) {
  fill_buffer(b, 0, 40);
  b.expect_write(reg::kIrqEnable, 7, false, "IRQ_ENABLE");
  al::Desc d = base_desc();
  push_exact(b, d, distance_for(d, 3, 1, 2));
  b.wait_quiet(500000);
  uint32_t irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 1) b.fail("IRQ_STATUS 0x%x after a SENT frame, expected 1", irq);
  if (!b.irq_out()) b.fail("o_irq low with DONE pending and enabled");
  b.idle(1);
  b.expect_write(reg::kIrqStatus, 1, false, "IRQ_STATUS clear");
  b.idle(2);
  if (b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS") != 0) b.fail("IRQ_STATUS not cleared");
  if (b.irq_out()) b.fail("o_irq high with nothing pending");
  b.check_batch();

  std::printf("  LATE and ERROR interrupt bits\n");
  int id = push_exact(b, d, -800);
  b.frame(id).expect = Expect::kLate;
  b.wait_quiet(100000);
  b.expect_read(0x044, true, "unmapped");
  irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 7) b.fail("IRQ_STATUS 0x%x, expected 7", irq);
  b.expect_write(reg::kIrqEnable, 0, false, "IRQ_ENABLE");
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  b.expect_write(reg::kError, 0x7F, false, "ERROR clear");
  b.check_batch();
}


void test_record_latency(Bench& b) {
  fill_buffer(b, 0, 41);
  for (int lane = 0; lane < 5; lane += 2) {
    al::Desc d = base_desc();
    d.psdu_len = 7;
    int id = push_exact(b, d, distance_for(d, 20, lane, 6));
    const Frame& f = b.frame(id);
    uint64_t c_dec = f.push_cycle + kArmLatency + kDecideLatency;
    size_t chips = al::frame_chips(f.d, f.txbuf.data(), static_cast<uint8_t>(b.seq_next())).size();
    uint64_t g_first = (c_dec + al::kLeadFixed + static_cast<uint64_t>(max_lead(d)) + 20) * 5 + static_cast<uint64_t>(lane);
    uint64_t c31 = (g_first + 4 * (chips - 1) + 31) / 5;

    // Poll REC_STATUS every cycle around the last sample
    b.run_until(c31 - 12);
    std::vector<Beat> polls(24);
    for (auto& p : polls) p.addr = reg::kRecStatus;
    b.transfer(polls);
    uint64_t first_valid = 0;
    for (const auto& p : polls) {
      if ((p.rdata & 1) && first_valid == 0) first_valid = p.data_cycle;
    }
    std::printf("  lane %d: last sample in cycle %llu, record first read in cycle %llu\n", lane,
                static_cast<unsigned long long>(c31), static_cast<unsigned long long>(first_valid));
    if (first_valid == 0 || first_valid > c31 + kRecordLatency + 1)
      b.fail("record not readable within RECORD_LATENCY of the last sample in cycle %llu", static_cast<unsigned long long>(c31));
    if (first_valid != 0 && first_valid + 1 < c31)
      b.fail("record readable in cycle %llu, before the last sample in cycle %llu", static_cast<unsigned long long>(first_valid),
             static_cast<unsigned long long>(c31));
    settle(b);
  }
}

void test_meeting_requests(Bench& b) {
  fill_buffer(b, 0, 42);

  // SEQ_NEXT written in the arm cycle: the frame takes the old value
  std::printf("  SEQ_NEXT write in the arm cycle\n");
  b.set_seq_next(40);
  al::Desc d = base_desc();
  d.auto_hdr = true;
  d.timing = al::kImmediate;
  b.stage(d);
  std::vector<Beat> beats(3);
  beats[0].addr = reg::kDescPush;
  beats[0].write = true;
  beats[1].addr = reg::kSeqNext;
  beats[1].write = true;
  beats[1].wdata = 200;
  beats[2].addr = reg::kSeqNext;
  uint64_t push_cycle = b.cycle() + 1;
  int id = b.push_staged_with(d, beats);
  if (beats[0].data_cycle != push_cycle || beats[1].data_cycle != push_cycle + kArmLatency)
    b.fail("SEQ_NEXT write not in the arm cycle");
  if (beats[2].rdata != 200) b.fail("SEQ_NEXT reads %u after a write in the arm cycle, expected 200", beats[2].rdata);
  b.frame(id).expect = Expect::kSent;
  settle(b);
  b.assume_seq_next(200);

  // Abort between arm and decision, at time and immediate
  for (int timing : {al::kAtTime, al::kImmediate}) {
    std::printf("  abort between arm and decision, %s\n", timing == al::kAtTime ? "at time" : "immediate");
    al::Desc a = base_desc();
    a.timing = timing;
    set_first(a, (b.now_time() + 2000 * 80) & kMask);
    b.stage(a);
    std::vector<Beat> pair(2);
    pair[0].addr = reg::kDescPush;
    pair[0].write = true;
    pair[1].addr = reg::kCtrl;
    pair[1].write = true;
    pair[1].wdata = 1;
    int aborted = b.push_staged_with(a, pair);
    b.note_abort(pair[1].data_cycle + 1);
    b.frame(aborted).expect = Expect::kAborted;
    b.wait_quiet(100000);
    const Frame& f = b.frame(aborted);
    if (timing == al::kImmediate && f.have_record && f.record.ts != 0)
      b.fail("immediate frame aborted before its decision has timestamp 0x%010llx, expected 0",
             static_cast<unsigned long long>(f.record.ts));
    b.check_batch();
  }

  // Nine records without a pop: the ninth is dropped and its buffer still released
  std::printf("  record FIFO overflow\n");
  for (int k = 0; k < 9; k++) {
    al::Desc late = base_desc();
    set_first(late, (b.now_time() - 100000) & kMask);
    int lid = b.push(late);
    b.frame(lid).expect = k < 8 ? Expect::kLate : Expect::kDropped;
    b.idle(20);
  }
  uint32_t err = b.expect_read(reg::kError, false, "ERROR");
  if (err != reg::kErrRecordOvf) b.fail("ERROR 0x%02x after nine records, expected RECORD_OVF alone", err);
  uint32_t st = b.status();
  if (((st >> 4) & 15) != 8) b.fail("STATUS record count %u, expected 8", (st >> 4) & 15);
  if (st & (reg::kStatusBuf0 | reg::kStatusBuf1)) b.fail("buffer owned after the dropped record (STATUS 0x%08x)", st);
  b.expect_write(reg::kError, 0x7F, false, "ERROR clear");
  settle(b);
}

}  // namespace

std::vector<Test> directed_tests(const std::string& build) {
  return {
      {"modes", test_modes, ""},
      {"lanes_phases", test_lanes_phases, ""},
      {"antenna_delay", test_antenna_delay, ""},
      {"immediate", test_immediate, "design review row 8"},
      {"time_wrap", test_time_wrap, ""},
      {"late", test_late, "design review row 1"},
      {"late_boundary", test_late_boundary, ""},
      {"back_to_back", test_back_to_back, "design review rows 1 and 3"},
      {"back_to_back_long_lead", test_back_to_back_long_lead, "design review row 3"},
      {"abort_in_lead", test_abort_in_lead, ""},
      {"queue_full_invalid", test_queue_full_and_invalid, ""},
      {"owned_buffer", test_owned_buffer, ""},
      {"time_load_busy", test_time_load_busy, ""},
      {"abort_mid_frame", test_abort_mid_frame, ""},
      {"abort_overlap", test_abort_overlap, "design review row 2"},
      {"flush", test_flush, ""},
      {"psdu_shapes", test_psdu_shapes, ""},
      {"code_index", test_code_index, ""},
      {"preamble_lengths", test_preamble_lengths, ""},
      {"long_payloads", test_long_payloads, ""},
      {"afe", test_afe, ""},
      {"reset", test_reset, "design review row 5"},
      {"sqnr_frame", [build](Bench& b) { test_sqnr_frame(b, build + "/sqnr_frame.txt"); }, ""},
      {"bus", test_bus, "design review row 9"},
      {"irq", test_irq, ""},
      {"record_latency", test_record_latency, ""},
      {"meeting_requests", test_meeting_requests, ""},
  };
}
