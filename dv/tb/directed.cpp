// Directed top-level tests

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

using namespace tb;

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

  LastPulse pulse = last_pulse(b, id, seq);
  uint64_t t_last = pulse.time;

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
              sym_len == al::kSym512 ? 512 : 128, pulse.zeros_after, lo_lead, lo_lag);

  // Premise: a 512-chip payload's last burst lies in the first half of its symbol
  if (sym_len == al::kSym512 && pulse.zeros_after < 256)
    b.fail("premise: the last burst leaves %zu zero chips of its 512-chip symbol, not an early burst",
           pulse.zeros_after);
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
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
  settle(b);

  // Every invalid field, one at a time
  std::vector<std::pair<const char*, std::function<void(al::Desc&)>>> cases = {
      {"slot timing", [](al::Desc& d) { d.timing = 2; }},
      {"response block outside response mode", [](al::Desc& d) { d.psdu_len = 30; d.resp_enable = true; }},
      {"PSDU length 1", [](al::Desc& d) { d.psdu_len = 1; }},
      {"PSDU length 4 with header", [](al::Desc& d) { d.psdu_len = 4; d.auto_hdr = true; }},
      {"PSDU length 1 with header", [](al::Desc& d) { d.psdu_len = 1; d.auto_hdr = true; }},
      {"symbol length code 3", [](al::Desc& d) { d.sym_len = 3; }},
      {"code index 18", [](al::Desc& d) { d.code_index = 18; }},
      {"code index 31", [](al::Desc& d) { d.code_index = 31; }},
      {"SFD 0", [](al::Desc& d) { d.sfd = 0; }},
      {"preamble 15", [](al::Desc& d) { d.preamble_len = 15; }},
      {"preamble 1025", [](al::Desc& d) { d.preamble_len = 1025; }},
      {"STS mode 3", [](al::Desc& d) { d.sts_mode = 3; }},
      {"STS segment code 3", [](al::Desc& d) { d.sts_mode = 1; d.sts_segments = 3; }},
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
    b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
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
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");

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
  b.expect_read(0x03C, true, "gap before the slot registers");
  b.expect_read(0x070, true, "gap after the test registers");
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
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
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
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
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
  expect_first_after_reset(b, beats, "SEQ_NEXT write held over reset");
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
  expect_first_after_reset(b, push, "DESC_PUSH held over reset");
  if (push[1].rdata != reg::kErrPushInvalid) b.fail("ERROR 0x%02x after the held push", push[1].rdata);
  b.check_batch();
}

// A buffer write held over the reset that cuts the frame owning the buffer
void test_reset_owned_write(Bench& b) {
  fill_buffer(b, 1, 66);
  al::Desc a = base_desc();
  a.buffer = 1;
  a.psdu_len = 40;
  int id = push_exact(b, a, distance_for(a, 10, 2, 4));
  if (id < 0) return;
  b.run_until(chip_cycle(b.frame(id), 10, 2, 0) + 2000);
  if (!(b.status() & reg::kStatusBuf1)) b.fail("buffer 1 not owned by the frame on the air");

  std::printf("  buffer 1 write in the last cycle of a reset that cuts its frame, read in the first after\n");
  const uint32_t offset = 0x20;
  const uint32_t value = 0x6D5AC3E1;
  std::vector<Beat> beats = {write_beat(reg::kTxBuf1 + offset, value), read_beat(reg::kTxBuf1 + offset)};
  b.reset_with_transfers(4, beats);
  expect_first_after_reset(b, beats, "buffer write held over reset");
  if (beats[0].error) b.fail("write to the buffer of the cut frame got ERROR");
  mirror_write(b, 1, offset, value, 0xF);
  if (beats[1].error || beats[1].rdata != value)
    b.fail("buffer read in the first cycle after reset gives 0x%08x%s, expected 0x%08x", beats[1].rdata,
           beats[1].error ? " with ERROR" : "", value);
  if (beats[1].waits != 1) b.fail("read that meets the held write took %d wait states, expected 1", beats[1].waits);
  b.check_batch();
  uint32_t st = b.status();
  if (st != 0) b.fail("STATUS 0x%08x after reset, expected 0", st);
  if (b.expect_read(reg::kError, false, "ERROR") != 0) b.fail("an ERROR bit is set after the held buffer write");

  // Send the written word in the next frame's payload
  al::Desc n = base_desc();
  n.buffer = 1;
  n.psdu_len = 40;
  push_exact(b, n, distance_for(n, 8, 0, 9));
  settle(b);
}

// Reset while another slave holds i_hready low in its data phase, then an access to the block
void test_reset_other_slave(Bench& b) {
  fill_buffer(b, 0, 67);
  const int length = 5;
  for (int waits : {1, 3}) {
    for (bool in_reset : {false, true}) {
      al::Desc a = base_desc();
      a.psdu_len = 24;
      int id = push_exact(b, a, distance_for(a, 10, 3, 1));
      if (id < 0) return;
      b.run_until(chip_cycle(b.frame(id), 10, 3, 0) + 1500);
      uint64_t start = b.cycle() + 2;
      uint64_t end = start + length;

      // End the other slave's data phase in the first cycle after reset or in the last reset cycle
      uint64_t ready = in_reset ? end - 1 : end;
      Beat other = write_beat(0x040, 0x12345678);
      other.sel = false;
      other.other_waits = waits;
      std::vector<Beat> beats = {other, read_beat(reg::kSystimeLo), read_beat(reg::kStatus)};
      std::printf("  reset in mid-frame, other slave with %d wait state%s ending in the %s, SYSTIME_LO behind it\n",
                  waits, waits == 1 ? "" : "s", in_reset ? "last reset cycle" : "first cycle after reset");
      b.reset_during(start, length, ready - static_cast<uint64_t>(waits) - 1, beats);
      if (b.reset_end() != end)
        b.fail("reset ended in cycle %llu, planned %llu", static_cast<unsigned long long>(b.reset_end()),
               static_cast<unsigned long long>(end));
      if (beats[0].waits != waits || beats[0].data_cycle != ready)
        b.fail("other slave's data phase ended in cycle %llu after %d wait states, planned %llu after %d",
               static_cast<unsigned long long>(beats[0].data_cycle), beats[0].waits, static_cast<unsigned long long>(ready),
               waits);

      // The block takes the address phase when the other slave's data phase ends
      uint64_t data_cycle = ready + 1;
      uint64_t want_time = (data_cycle - end) * 80;
      if (beats[1].addr_cycle != ready || beats[1].data_cycle != data_cycle || beats[1].error)
        b.fail("SYSTIME_LO with address phase in cycle %llu%s completed in cycle %llu, expected %llu and %llu",
               static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? " with ERROR" : "",
               static_cast<unsigned long long>(beats[1].data_cycle), static_cast<unsigned long long>(ready),
               static_cast<unsigned long long>(data_cycle));
      if (beats[1].rdata != want_time)
        b.fail("SYSTIME_LO reads %u, expected %llu", beats[1].rdata, static_cast<unsigned long long>(want_time));
      if (beats[2].error || beats[2].rdata != 0) b.fail("STATUS after reset reads 0x%08x", beats[2].rdata);
      b.check_batch();
    }
  }

  // Send a frame after the last reset
  al::Desc n = base_desc();
  n.auto_hdr = true;
  push_exact(b, n, distance_for(n, 10, 0, 12));
  settle(b);
}

// Reset in the wait state of a buffer read that meets a write
void test_reset_wait_read(Bench& b) {
  fill_buffer(b, 0, 68);
  for (int length : {1, 4}) {
    uint32_t offset = 0x100 + 8 * static_cast<uint32_t>(length);
    uint32_t value = 0xC0DE0000u | static_cast<uint32_t>(length);
    std::vector<Beat> trial = {write_beat(reg::kTxBuf0 + offset + 4, value), read_beat(reg::kTxBuf0 + offset + 4)};
    b.transfer(trial);
    mirror_write(b, 0, offset + 4, value, 0xF);
    if (trial[1].waits != 1 || trial[1].rdata != value)
      b.fail("read that meets a write took %d wait states and gives 0x%08x", trial[1].waits, trial[1].rdata);

    // Write, then the read whose first data-phase cycle is the first reset cycle
    std::printf("  reset of %d cycle%s in the wait state of a buffer read that meets a write\n", length,
                length == 1 ? "" : "s");
    std::vector<Beat> beats = {write_beat(reg::kTxBuf0 + offset, value), read_beat(reg::kTxBuf0 + offset),
                               read_beat(reg::kStatus)};
    uint64_t first = b.cycle();
    b.reset_during(first + 2, length, first, beats);
    if (beats[0].error || beats[0].data_cycle != first + 1) b.fail("buffer write before the reset did not complete");
    mirror_write(b, 0, offset, value, 0xF);
    if (beats[1].error || beats[1].rdata != value)
      b.fail("read held over reset gives 0x%08x%s, expected 0x%08x", beats[1].rdata, beats[1].error ? " with ERROR" : "",
             value);

    // The held read starts its RAM read when reset ends, so it waits one cycle
    if (beats[1].data_cycle != b.reset_end() + 1)
      b.fail("read held over reset completed in cycle %llu, expected %llu, the second after reset",
             static_cast<unsigned long long>(beats[1].data_cycle), static_cast<unsigned long long>(b.reset_end() + 1));
    if (beats[2].addr_cycle != beats[1].data_cycle || beats[2].error || beats[2].rdata != 0)
      b.fail("STATUS with address phase in cycle %llu reads 0x%08x after reset", static_cast<unsigned long long>(beats[2].addr_cycle),
             beats[2].rdata);
  }

  // Send the buffer to check every byte
  al::Desc d = base_desc();
  d.psdu_len = 600;
  push_exact(b, d, distance_for(d, 6, 1, 3));
  settle(b);
}

// Reset in the wait state of a narrow buffer write, which is then performed with its wait state again
void test_reset_wait_buffer(Bench& b) {
  fill_buffer(b, 1, 69);
  struct Narrow {
    uint32_t lane;
    uint8_t size;
    int length;
  };
  for (const Narrow& n : {Narrow{1, 0, 1}, Narrow{3, 0, 3}, Narrow{2, 1, 2}}) {
    uint32_t offset = 0x200 + 4 * n.lane;
    uint32_t lanes = (n.size == 0 ? 1u : 3u) << n.lane;
    uint32_t data = 0xA5C3965Au ^ (n.lane * 0x01010101u);
    uint32_t before = mirror_word(b, 1, offset);
    uint32_t want = before;
    for (uint32_t j = 0; j < 4; j++)
      if ((lanes >> j) & 1) want = (want & ~(0xFFu << (8 * j))) | (data & (0xFFu << (8 * j)));
    std::printf("  reset of %d cycle%s in the wait state of a %s write to byte lane %u\n", n.length,
                n.length == 1 ? "" : "s", n.size == 0 ? "byte" : "halfword", n.lane);
    Beat idle_beat;
    idle_beat.trans = kIdle;
    std::vector<Beat> beats = {write_beat(reg::kTxBuf1 + offset + n.lane, data, n.size), idle_beat,
                               read_beat(reg::kTxBuf1 + offset)};
    uint64_t first = b.cycle();
    b.reset_during(first + 1, n.length, first, beats);
    mirror_write(b, 1, offset, data, lanes);
    if (beats[0].error || beats[0].data_cycle != b.reset_end() + 1)
      b.fail("narrow write held over reset completed in cycle %llu%s, expected %llu after its wait state",
             static_cast<unsigned long long>(beats[0].data_cycle), beats[0].error ? " with ERROR" : "",
             static_cast<unsigned long long>(b.reset_end() + 1));
    if (beats[2].error || beats[2].rdata != want)
      b.fail("word after the held narrow write reads 0x%08x, expected 0x%08x (0x%08x before)", beats[2].rdata, want, before);
  }
  if (b.expect_read(reg::kError, false, "ERROR") != 0) b.fail("an ERROR bit is set after the held buffer writes");

  // Send the buffer to check every byte
  al::Desc d = base_desc();
  d.buffer = 1;
  d.psdu_len = 600;
  push_exact(b, d, distance_for(d, 6, 2, 3));
  settle(b);
}

void test_sqnr_frame(Bench& b, const std::string& dump) {
  fill_buffer(b, 0, 39);
  al::Desc d = base_desc();
  d.sym_len = al::kSym128;
  d.psdu_len = 96;  // 128 data and 24 parity symbols, 918 data symbols with the tail, 996 with the PHR
  d.gain = 63;
  d.preamble_len = 64;
  set_sts(d, al::kStsBeforePhr, 0, 39);
  std::printf("  996 data symbols and a one-segment STS at gain 63\n");
  int id = push_exact(b, d, distance_for(d, 7, 2, 13));
  b.dump_frame(id, dump);
  settle(b);
}

void test_bus(Bench& b) {
  std::printf("  ID, VERSION and reset values\n");
  if (b.expect_read(reg::kId, false, "ID") != 0x414C5558) b.fail("ID reads wrong");
  if (b.expect_read(reg::kVersion, false, "VERSION") != 0x00010004) b.fail("VERSION reads wrong");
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
  b.expect_read(0x070, true, "unmapped");
  irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 7) b.fail("IRQ_STATUS 0x%x, expected 7", irq);
  b.expect_write(reg::kIrqEnable, 0, false, "IRQ_ENABLE");
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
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
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
  settle(b);
}


// Slot-timer, test-mode and STS registers

void test_registers(Bench& b) {
  std::printf("  reset values of the slot-timer, test-mode and STS registers\n");
  for (uint32_t r : {reg::kSlotCtrl, reg::kSlotStartLo, reg::kSlotStartHi, reg::kSlotPeriod, reg::kSlotCorr,
                     reg::kSlotJitterSeed, reg::kSlotNextLo, reg::kSlotNextHi, reg::kTestCtrl, reg::kTestCw, reg::kTestPn,
                     reg::kTestRepeat, reg::kDSlotOffset, reg::kDSts}) {
    uint32_t value = b.expect_read(r, false, "reset value");
    if (value != 0) b.fail("register 0x%03x reads 0x%08x after reset, expected 0", r, value);
  }

  std::printf("  read-back with reserved bits written as ones\n");
  struct Field {
    uint32_t addr;
    uint32_t mask;
  };
  const Field fields[] = {{reg::kSlotStartLo, 0xFFFFFFFF}, {reg::kSlotStartHi, 0xFF},        {reg::kSlotPeriod, 0xFFFFFFFF},
                          {reg::kSlotCorr, 0xFFFFFFFF},    {reg::kSlotJitterSeed, 0xFFFF},    {reg::kTestCw, 0xFF},
                          {reg::kTestPn, 0x3F017FFF},      {reg::kTestRepeat, 0xFFFFFFFF},    {reg::kDSlotOffset, 0xFFFFFFFF},
                          {reg::kDSts, 0x33},              {reg::kDStsIv0, 0xFFFFFFFF},       {reg::kDStsIv0 + 4, 0xFFFFFFFF},
                          {reg::kDStsIv2, 0xFFFFFFFF}};
  for (uint32_t pattern : {0xFFFFFFFFu, 0xA5C35A3Cu, 0u}) {
    for (const Field& field : fields) {
      b.expect_write(field.addr, pattern, false, "register write");
      uint32_t value = b.expect_read(field.addr, false, "register read");
      if (value != (pattern & field.mask))
        b.fail("register 0x%03x reads 0x%08x after writing 0x%08x, expected 0x%08x", field.addr, value, pattern,
               pattern & field.mask);
    }
  }

  // Write the jitter fields of SLOT_CTRL with ENABLE clear
  b.expect_write(reg::kSlotCtrl, 0xFFFFFFFEu, false, "SLOT_CTRL");
  uint32_t ctrl = b.expect_read(reg::kSlotCtrl, false, "SLOT_CTRL");
  if (ctrl != 0x1F02) b.fail("SLOT_CTRL reads 0x%08x, expected 0x00001f02", ctrl);
  b.expect_write(reg::kSlotCtrl, 0, false, "SLOT_CTRL");

  // Write mode 0 with every other bit set
  b.expect_write(reg::kTestCtrl, 0xFFFFFFFCu, false, "TEST_CTRL");
  ctrl = b.expect_read(reg::kTestCtrl, false, "TEST_CTRL");
  if (ctrl != 0) b.fail("TEST_CTRL reads 0x%08x after a write of mode 0 with the other bits set", ctrl);

  std::printf("  STS key registers are write-only and read 0\n");
  for (uint32_t k = 0; k < 4; k++) {
    b.expect_write(reg::kDStsKey0 + 4 * k, 0x01234567u * (k + 3), false, "key write");
    uint32_t value = b.expect_read(reg::kDStsKey0 + 4 * k, false, "key read");
    if (value != 0) b.fail("D_STS_KEY%u reads 0x%08x, expected 0", k, value);
  }

  std::printf("  ERROR bits 7 and 8, STATUS bit 13\n");
  al::SlotConfig c;
  c.period = kSlotPeriodMin - 1;
  b.slot_enable(c, 1000 * 80, false);
  expect_errors(b, reg::kErrSlotRefused, "slot enable with a short period");
  uint32_t irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 4) b.fail("IRQ_STATUS 0x%x after SLOT_REFUSED, expected the ERROR bit alone", irq);
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  b.expect_write(reg::kTestPn, 0x3F000000u, false, "TEST_PN");
  b.expect_write(reg::kTestCtrl, al::kTestPn, true, "PN entry with seed 0");
  expect_errors(b, reg::kErrModeRefused, "PN entry with seed 0");
  irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 4) b.fail("IRQ_STATUS 0x%x after MODE_REFUSED, expected the ERROR bit alone", irq);
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  ctrl = b.expect_read(reg::kTestCtrl, false, "TEST_CTRL");
  if (ctrl != 0) b.fail("TEST_CTRL reads 0x%08x after a refused entry", ctrl);
  c.period = kSlotPeriodMin;
  b.slot_enable(c, 1000 * 80, true);
  uint32_t st = b.status();
  if (st != reg::kStatusSlotOn) b.fail("STATUS 0x%08x with the slot timer on, expected 0x%08x", st, reg::kStatusSlotOn);
  ctrl = b.expect_read(reg::kSlotCtrl, false, "SLOT_CTRL");
  if (ctrl != reg::kSlotEnable) b.fail("SLOT_CTRL reads 0x%08x with the timer on, expected 1", ctrl);
  b.slot_disable(true);
  st = b.status();
  if (st != 0) b.fail("STATUS 0x%08x after the slot timer is off, expected 0", st);
  b.check_batch();
}

// STS

void test_sts_modes(Bench& b) {
  fill_buffer(b, 0, 50);
  for (int mode : {al::kStsBeforePhr, al::kStsAfterPayload}) {
    for (int segments = 0; segments < 3; segments++) {
      al::Desc d = base_desc();
      set_sts(d, mode, segments, static_cast<uint32_t>(100 + 10 * mode + segments));
      d.psdu_len = 10 + 3 * segments;
      d.sym_len = segments == 1 ? al::kSym128 : al::kSym32;
      d.burst_mode = mode == al::kStsAfterPayload ? al::kPrf124 : al::kPrf62;
      d.shape = segments & 1;
      d.gain = 30 + 10 * segments + mode;
      std::printf("  STS %s, %d segments\n", mode == al::kStsBeforePhr ? "before the PHR" : "after the payload", 1 << segments);
      push_exact(b, d, distance_for(d, 4, segments + mode, 3 * segments + mode));
      settle(b);
    }
  }
}

void test_sts_long_preamble(Bench& b) {
  fill_buffer(b, 0, 51);
  al::Desc d = base_desc();
  set_sts(d, al::kStsBeforePhr, 2, 51);
  d.preamble_len = 1024;
  d.psdu_len = 7;
  d.gain = 63;
  std::printf("  four segments before the PHR behind a 1024-symbol preamble (%llu chips)\n",
              static_cast<unsigned long long>(frame_chip_count(d)));
  push_exact(b, d, distance_for(d, 6, 2, 11));
  settle(b, 5000000);
}

void test_sts_blink(Bench& b) {
  al::Desc d = base_desc();
  set_sts(d, al::kStsAfterPayload, 1, 52);
  d.psdu_len = 0;
  d.sym_len = al::kSym128;
  std::printf("  PHR-only blink followed by a two-segment STS\n");
  push_exact(b, d, distance_for(d, 8, 1, 4));
  settle(b);
}

void test_sts_wrap(Bench& b) {
  fill_buffer(b, 0, 53);
  al::Desc d = base_desc();
  set_sts(d, al::kStsBeforePhr, 0, 53);
  d.psdu_len = 6;

  // Load a time that puts the wrap about 10,000 chips into the STS, with some slack for the cycles up to the decision
  uint64_t into = al::frame_span_units(d) + 10000 * 64 + static_cast<uint64_t>(al::kLeadFixed + max_lead(d) + 100) * 80;
  uint64_t start = ((uint64_t{1} << 40) - into) & ~uint64_t{0xF};
  b.load_time(start, true);
  int id = push_exact(b, d, distance_for(d, 30, 3, 9));
  uint64_t sts_start = (first_of(b.frame(id).d) + sts_first_chip(d) * 64) & kMask;
  uint64_t sts_end = (sts_start + al::sts_chip_count(d) * 64) & kMask;
  std::printf("  STS from 0x%010llx to 0x%010llx\n", static_cast<unsigned long long>(sts_start),
              static_cast<unsigned long long>(sts_end));
  if (sts_end > sts_start) b.fail("the STS does not cross the 40-bit wrap");
  settle(b);
}

void test_sts_lane4_phase15(Bench& b) {
  fill_buffer(b, 0, 54);
  for (int mode : {al::kStsBeforePhr, al::kStsAfterPayload}) {
    al::Desc d = base_desc();
    set_sts(d, mode, 0, static_cast<uint32_t>(54 + mode));
    d.shape = mode - 1;
    std::printf("  lane 4, phase 15, STS %s\n", mode == al::kStsBeforePhr ? "before the PHR" : "after the payload");
    push_exact(b, d, distance_for(d, 3, 4, 15));
    settle(b);
  }
}

void test_sts_abort(Bench& b) {
  fill_buffer(b, 0, 55);
  fill_buffer(b, 1, 56);
  for (int mode : {al::kStsBeforePhr, al::kStsAfterPayload}) {
    for (int in_gap = 0; in_gap < 2; in_gap++) {
      al::Desc a = base_desc();
      set_sts(a, mode, 1, static_cast<uint32_t>(560 + 2 * mode + in_gap));
      a.psdu_len = 8;
      a.lag = {6, 3, 40};
      int lane = 1 + in_gap;
      int id = push_exact(b, a, distance_for(a, 25, lane, 5 + mode));
      uint64_t chip = sts_first_chip(a) + (in_gap ? 512 + 32768 + 300 : 512 + 12345);
      uint64_t abort_at = chip_cycle(b.frame(id), 25, lane, chip);
      b.frame(id).expect = Expect::kAborted;

      // Queue a frame under another key, whose keystream must restart at block 0
      al::Desc next = base_desc();
      set_sts(next, mode, 0, static_cast<uint32_t>(570 + 2 * mode + in_gap));
      next.buffer = 1;
      set_first(next, b.time_at(abort_at + 600));
      b.frame(b.push(next)).expect = Expect::kSent;
      std::printf("  abort %s of a two-segment STS %s, then a frame under another key\n",
                  in_gap ? "in the gap between the segments" : "inside the first segment",
                  mode == al::kStsBeforePhr ? "before the PHR" : "after the payload");
      b.run_until(abort_at - 2);
      b.abort();
      if (b.abort_cycle() != abort_at)
        b.fail("abort applied in cycle %llu, planned %llu", static_cast<unsigned long long>(b.abort_cycle()),
               static_cast<unsigned long long>(abort_at));
      settle(b);
    }
  }
}

void test_sts_back_to_back(Bench& b) {
  fill_buffer(b, 0, 57);
  fill_buffer(b, 1, 58);
  constexpr uint16_t kLoLead = 1997;  // 5 us
  al::Desc a = base_desc();
  set_sts(a, al::kStsAfterPayload, 0, 57);
  a.sym_len = al::kSym128;
  a.psdu_len = 10;
  a.lead = {20, 10, kLoLead};
  a.lag = {5, 5, 1000};
  int id = push_exact(b, a, distance_for(a, 5, 3, 6));
  int seq = b.seq_next();

  LastPulse pulse = last_pulse(b, id, seq);
  uint64_t t_last = pulse.time;

  // Change mode, shape, gain, STS position and key
  al::Desc n = base_desc();
  set_sts(n, al::kStsBeforePhr, 1, 58);
  n.buffer = 1;
  n.sym_len = al::kSym32;
  n.burst_mode = al::kPrf124;
  n.shape = 1;
  n.gain = 63;
  n.antd = 77;
  n.lead = {20, 10, kLoLead};
  n.lag = {5, 5, 30};
  set_first(n, (t_last + kTwoMicroseconds + 5) & kMask);
  uint64_t gap_cycles = ((first_of(n) - (first_of(b.frame(id).d) + 64 * pulse.chips)) & kMask) / 80;
  std::printf("  frame 2 us after the last STS pulse (%zu zero chips after it, %llu cycles from the last chip), "
              "lo_en lead %d, lag %d\n",
              pulse.zeros_after, static_cast<unsigned long long>(gap_cycles), kLoLead, a.lag[2]);
  if (a.lag[2] <= gap_cycles) b.fail("the lo_en lag does not bridge the gap");
  b.frame(b.push(n)).expect = Expect::kSent;
  settle(b);
}

void test_sts_key_change(Bench& b) {
  fill_buffer(b, 0, 59);
  al::Desc a = base_desc();
  set_sts(a, al::kStsAfterPayload, 0, 59);
  a.psdu_len = 4;
  int id = push_exact(b, a, distance_for(a, 10, 0, 2));

  // Write a new key, IV and STS mode in mid-STS, which only the next push may take
  uint64_t mid_sts = chip_cycle(b.frame(id), 10, 0, sts_first_chip(a) + 9000);
  b.run_until(mid_sts);
  al::Desc n = a;
  set_sts(n, al::kStsBeforePhr, 0, 60);
  n.buffer = 0;
  std::printf("  key, IV and STS mode written in the middle of the STS\n");
  for (uint32_t k = 0; k < 4; k++) b.expect_write(reg::kDStsKey0 + 4 * k, n.sts_key[k], false, "key write");
  for (uint32_t k = 0; k < 3; k++) b.expect_write(reg::kDStsIv0 + 4 * k, n.sts_iv[k], false, "IV write");
  b.expect_write(reg::kDSts, static_cast<uint32_t>(n.sts_mode), false, "D_STS write");
  uint32_t st = b.status();
  if (!(st & reg::kStatusBusy) || !b.enable_at(0, b.cycle() - 1)) b.fail("the first frame is not on the air any more");
  set_first(n, (first_of(b.frame(id).d) + frame_chip_count(a) * 64 + 3000 * 80) & kMask);
  b.write(reg::kDTimeLo, static_cast<uint32_t>(n.sched_time));
  b.write(reg::kDTimeHi, static_cast<uint32_t>(n.sched_time >> 32));
  b.push_staged(n);
  settle(b);
}

void test_reset_sts(Bench& b) {
  fill_buffer(b, 0, 61);
  al::SlotConfig c;
  c.period = 3194880;
  c.corr = 858993;
  b.slot_enable(c, 5000 * 80, true);
  al::Desc a = base_desc();
  set_sts(a, al::kStsBeforePhr, 1, 61);
  int id = push_exact(b, a, distance_for(a, 12, 2, 7));
  uint64_t mid_sts = chip_cycle(b.frame(id), 12, 2, sts_first_chip(a) + 40000);
  b.run_until(mid_sts);

  std::printf("  reset in the second STS segment with the slot timer on, reads in the last reset cycle and the first after\n");
  std::vector<Beat> beats(2);
  beats[0].addr = reg::kSlotCtrl;
  beats[1].addr = reg::kStatus;
  b.reset_with_transfers(5, beats);
  expect_first_after_reset(b, beats, "SLOT_CTRL read held over reset");
  if (beats[0].error || beats[0].rdata != 0) b.fail("SLOT_CTRL read over reset gives 0x%08x", beats[0].rdata);
  if (beats[1].error || beats[1].rdata != 0) b.fail("STATUS read in the first cycle after reset gives 0x%08x", beats[1].rdata);
  b.check_batch();
  b.check_slot_next("after reset");
  al::Desc slot = base_desc();
  slot.timing = al::kAtSlot;
  b.push(slot, true);
  expect_errors(b, reg::kErrPushInvalid, "slot push after reset");

  // Send a frame under another key after the reset
  al::Desc n = base_desc();
  set_sts(n, al::kStsBeforePhr, 0, 62);
  push_exact(b, n, distance_for(n, 5, 4, 0));
  settle(b);
}

// TDMA slot timer

constexpr uint32_t kPeriod100us = 3194880;
constexpr int32_t kPpm200 = 858993;  // 200e-6 * 2^32

// Offset that puts candidate k's first chip distance units after the decision time
uint32_t offset_for(const SlotRun& run, uint64_t k, const al::Desc& d, uint64_t t_dec, int64_t distance) {
  uint64_t slot = al::slot_start(run.config, k) + al::slot_jitter(run.config, k);
  uint64_t value = (t_dec + static_cast<uint64_t>(distance) + al::frame_span_units(d) - slot - d.antd) & kMask;
  return static_cast<uint32_t>(value);
}

// Push a slot frame with its DESC_PUSH data phase in a given cycle
int push_slot_at(Bench& b, const al::Desc& d, uint64_t data_cycle) {
  if (b.cycle() + 1 > data_cycle) {
    b.fail("slot push planned for cycle %llu, which has passed", static_cast<unsigned long long>(data_cycle));
    return -1;
  }
  b.run_until(data_cycle - 1);
  int id = b.push_staged(d);
  if (id >= 0 && b.frame(id).push_cycle != data_cycle)
    b.fail("DESC_PUSH data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(b.frame(id).push_cycle),
           static_cast<unsigned long long>(data_cycle));
  return id;
}

// The record's T_r is candidate k's, or k+1's when second is set
void expect_slot_ts(Bench& b, int id, const SlotRun& run, uint64_t k, bool second, const char* what) {
  const Frame& f = b.frame(id);
  uint64_t n = k + (second ? 1 : 0);
  uint64_t want = al::t_r_slot(f.d, al::slot_start(run.config, n), al::slot_jitter(run.config, n));
  if (!f.have_record) return;
  if (f.record.ts != want)
    b.fail("%s: T_r 0x%010llx, expected slot %llu's 0x%010llx", what, static_cast<unsigned long long>(f.record.ts),
           static_cast<unsigned long long>(n), static_cast<unsigned long long>(want));
}

al::Desc slot_desc() {
  al::Desc d = base_desc();
  d.timing = al::kAtSlot;
  d.psdu_len = 0;
  return d;
}

void test_slot_enable(Bench& b) {
  b.check_slot_next("timer off");

  // Stage a slot frame first, so that its push can follow the enabling write at once
  al::SlotConfig c;
  c.period = 100003;
  c.corr = kPpm200;
  al::Desc d = slot_desc();
  d.antd = 0x321;
  b.stage(d);
  uint64_t enable_cycle = b.cycle() + 2 + 11;
  int64_t ahead = kSlotEnableLead * 80;
  uint64_t s0 = (b.time_at(enable_cycle) + static_cast<uint64_t>(ahead)) & kMask;
  uint64_t c_dec = enable_cycle + kSlotReadyLatency + kDecideLatency;
  int64_t boundary = static_cast<int64_t>(al::kLeadFixed + max_lead(d)) * 80;
  al::SlotConfig probe = c;
  probe.start = s0;
  SlotRun planned;
  planned.config = probe;
  d.slot_offset = offset_for(planned, 0, d, b.time_at(c_dec), boundary);
  b.write(reg::kDSlotOffset, d.slot_offset);

  std::printf("  enable with S_0 exactly SLOT_ENABLE_LEAD ahead, push in the next cycle\n");
  if (!b.slot_enable(c, ahead, true)) return;
  if (b.slot_run().enable_cycle != enable_cycle) b.fail("enabling write off its planned cycle");
  int id = b.push_staged(d);
  uint32_t st = b.status();
  if (!(st & reg::kStatusSlotOn)) b.fail("STATUS 0x%08x without SLOT_ON", st);
  b.check_slot_next("just after enable");

  // Read SLOT_NEXT as slots pass. The offset puts S_0 exactly on the late boundary for an arm SLOT_READY_LATENCY
  // after the enable, so a later arm would move the frame to S_1.
  const SlotRun& run = b.slot_run();
  b.run_until(run.reach_cycle(0) + 5);
  b.check_slot_next("after S_0");
  b.run_until(run.reach_cycle(4) + 9);
  b.check_slot_next("after S_4");
  b.wait_quiet(3000000);
  std::printf("  first frame armed SLOT_READY_LATENCY after the enable, on S_0 at the late boundary\n");
  expect_slot_ts(b, id, run, 0, false, "frame pushed at enable");
  b.check_batch();

  // Arm one and two cycles after the time reaches a slot start
  for (int arm_after = 1; arm_after <= 2; arm_after++) {
    uint64_t k = run.offered(b.cycle()) + 3;
    uint64_t c_arm = run.reach_cycle(k) + static_cast<uint64_t>(arm_after);
    uint64_t pair = run.offered(c_arm);
    al::Desc e = slot_desc();
    e.antd = static_cast<uint16_t>(0x100 * arm_after + 5);
    b.stage(e);
    // After the step, also a start one period earlier would be on time, so a late step shows in T_r
    int64_t margin = 7 * 80 + 3 * arm_after + (arm_after >= kSlotStepLatency ? static_cast<int64_t>(c.period) + 200 : 0);
    e.slot_offset = offset_for(run, pair, e, b.time_at(c_arm + kDecideLatency), boundary + margin);
    b.write(reg::kDSlotOffset, e.slot_offset);
    std::printf("  arm %d cycle%s after the time reaches S_%llu: the pair starts at S_%llu\n", arm_after,
                arm_after > 1 ? "s" : "", static_cast<unsigned long long>(k), static_cast<unsigned long long>(pair));
    if (pair != (arm_after < kSlotStepLatency ? k : k + 1)) b.fail("bench slot model disagrees with SLOT_STEP_LATENCY");
    int eid = push_slot_at(b, e, c_arm - kArmLatency);
    b.wait_quiet(3000000);
    expect_slot_ts(b, eid, run, pair, false, "frame armed at a slot step");
    b.check_batch();
    b.check_slot_next("after the frame");
  }
  b.slot_disable(true);
  b.check_slot_next("timer off again");
}

void test_slot_drift(Bench& b) {
  struct Phase {
    const char* what;
    uint32_t period;
    int32_t corr;
    bool jitter;
    int width;
    uint16_t seed;
    int frames;
    uint64_t pause;
  };
  const Phase phases[] = {
      {"100 us at +200 ppm, 12-bit jitter", kPeriod100us + 1237, kPpm200, true, 12, 0xACE1, 3, 0},
      {"100 us at -200 ppm, 16-bit jitter", kPeriod100us - 777, -kPpm200, true, 16, 0x1234, 3, 0},
      {"minimum period at -200 ppm, 5-bit jitter", kSlotPeriodMin, -kPpm200, true, 5, 0x0001, 4, 15000},
      {"odd short period at +200 ppm, no jitter", kSlotPeriodMin + 4321, kPpm200, false, 0, 0, 4, 9000},
  };
  std::mt19937_64& rng = b.rng();
  for (const Phase& phase : phases) {
    al::SlotConfig c;
    c.period = phase.period;
    c.corr = phase.corr;
    c.jitter = phase.jitter;
    c.jitter_width = phase.width;
    c.jitter_seed = phase.seed;
    std::printf("  %s\n", phase.what);
    if (!b.slot_enable(c, 3000 * 80, true)) return;
    const SlotRun& run = b.slot_run();
    for (int k = 0; k < phase.frames; k++) {
      if (phase.pause) b.idle(phase.pause + rng() % 1000);
      al::Desc d = slot_desc();
      d.psdu_len = k == 1 ? 9 : 0;
      d.auto_hdr = k == 1;
      d.antd = static_cast<uint16_t>(rng());
      d.shape = k & 1;

      // A long period leaves room for a plain offset; a short one needs the frame span on top
      uint64_t spread = phase.period < 1000000 ? 3 * uint64_t{phase.period} : uint64_t{phase.period} / 2;
      uint64_t floor = phase.period < 1000000 ? al::frame_span_units(d) + 400 * 80 : 0;
      d.slot_offset = static_cast<uint32_t>(floor + rng() % spread);
      b.stage(d);
      uint64_t c_arm = b.cycle() + 1 + kArmLatency;
      uint64_t pair = run.offered(c_arm);
      int id = b.push_staged(d);
      b.wait_quiet(3000000);
      const Frame& f = b.frame(id);
      uint64_t first = al::t_r_slot(d, al::slot_start(run.config, pair), al::slot_jitter(run.config, pair));
      if (f.have_record)
        std::printf("    pair S_%llu, S_%llu at arm, T_r 0x%010llx from the %s, %s\n", static_cast<unsigned long long>(pair),
                    static_cast<unsigned long long>(pair + 1), static_cast<unsigned long long>(f.record.ts),
                    f.record.ts == first ? "first" : "second", f.record.status == al::kSent ? "SENT" : "not sent");
      b.check_batch();
      b.check_slot_next("between slot frames");
    }
    b.slot_disable(true);
  }
}

void test_slot_candidates(Bench& b) {
  al::SlotConfig c;
  c.period = 400000;
  c.corr = 500000;
  c.jitter = true;
  c.jitter_width = 10;
  c.jitter_seed = 0x5EED;
  if (!b.slot_enable(c, 2000 * 80, true)) return;
  const SlotRun& run = b.slot_run();
  b.idle(kSlotReadyLatency);

  struct Case {
    const char* what;
    bool against_second;
    int64_t past_boundary;
    Expect expect;
    bool second;
  };
  const Case cases[] = {
      {"first candidate exactly on the boundary", false, 0, Expect::kSent, false},
      {"first candidate one unit late, second taken", false, -1, Expect::kSent, true},
      {"first candidate 5000 units late, second taken", false, -5000, Expect::kSent, true},
      {"both candidates late, LATE with the second's T_r", true, -1, Expect::kLate, true},
  };
  for (const Case& t : cases) {
    al::Desc d = slot_desc();
    d.preamble_len = t.expect == Expect::kLate ? 64 : 16;
    d.antd = 0x0777;
    d.lead = {30, 5, 60};
    int64_t boundary = static_cast<int64_t>(al::kLeadFixed + max_lead(d)) * 80;
    b.stage(d);
    uint64_t c_arm = b.cycle() + 1 + kArmLatency + 2;
    uint64_t pair = run.offered(c_arm);
    uint64_t t_dec = b.time_at(c_arm + kDecideLatency);
    d.slot_offset = offset_for(run, pair + (t.against_second ? 1 : 0), d, t_dec, boundary + t.past_boundary);
    if (d.slot_offset >= 0x80000000u) b.fail("%s: the slot is too far ahead for a positive offset", t.what);
    b.write(reg::kDSlotOffset, d.slot_offset);
    std::printf("  %s\n", t.what);
    int id = push_slot_at(b, d, c_arm - kArmLatency);
    if (id < 0) continue;
    b.frame(id).expect = t.expect;
    b.wait_quiet(3000000);
    expect_slot_ts(b, id, run, pair, t.second, t.what);
    b.check_batch();
  }
  b.slot_disable(true);
}

void test_slot_wrap(Bench& b) {
  b.load_time((uint64_t{1} << 40) - 30000 * 80, true);
  al::SlotConfig c;
  c.period = kPeriod100us;
  c.corr = -kPpm200;
  c.jitter = true;
  c.jitter_width = 8;
  c.jitter_seed = 0x00F0;
  if (!b.slot_enable(c, 6000 * 80, true)) return;
  const SlotRun& run = b.slot_run();
  uint64_t s1 = al::slot_start(run.config, 1);
  std::printf("  S_0 0x%010llx, S_1 0x%010llx across the wrap\n", static_cast<unsigned long long>(run.config.start),
              static_cast<unsigned long long>(s1));
  if (s1 > run.config.start) b.fail("S_1 does not wrap");
  b.check_slot_next("before the wrap");

  // S_0 is too close for the frame span, so the frame takes S_1 after the wrap
  al::Desc d = slot_desc();
  d.slot_offset = 0;
  b.stage(d);
  uint64_t pair = run.offered(b.cycle() + 1 + kArmLatency);
  int id = b.push_staged(d);
  b.wait_quiet(3000000);
  expect_slot_ts(b, id, run, pair, true, "frame in the wrapped slot");
  b.check_batch();
  b.check_slot_next("after the wrap");

  al::Desc e = slot_desc();
  e.slot_offset = 12345;
  e.psdu_len = 20;
  b.push(e);
  settle(b);
  b.slot_disable(true);
}

void test_slot_refused(Bench& b) {
  fill_buffer(b, 0, 63);
  fill_buffer(b, 1, 64);
  al::SlotConfig good;
  good.period = 200000;
  good.corr = -12345;

  // Refuse enabling writes
  auto refused = [&](const char* what, al::SlotConfig c, int64_t ahead) {
    std::printf("  enable refused: %s\n", what);
    b.slot_enable(c, ahead, false);
    expect_errors(b, reg::kErrSlotRefused, what);
    uint32_t st = b.status();
    if (st & reg::kStatusSlotOn) b.fail("%s: STATUS 0x%08x shows SLOT_ON", what, st);
    b.check_slot_next(what);
  };
  refused("S_0 one unit short of SLOT_ENABLE_LEAD", good, kSlotEnableLead * 80 - 1);
  refused("S_0 in the past", good, -80);
  refused("S_0 2^39 ahead", good, int64_t{1} << 39);
  al::SlotConfig c = good;
  c.period = kSlotPeriodMin - 1;
  refused("period 65535", c, 10000 * 80);
  c = good;
  c.jitter = true;
  c.jitter_width = 4;
  c.jitter_seed = 0;
  refused("jitter seed 0", c, 10000 * 80);
  c.jitter_seed = 1;
  c.jitter_width = 17;
  refused("jitter width 17", c, 10000 * 80);

  std::printf("  configuration writes while the timer runs\n");
  good.jitter = true;
  good.jitter_width = 3;
  good.jitter_seed = 0x4321;
  b.slot_enable(good, 10000 * 80, true);
  const uint32_t config_regs[] = {reg::kSlotStartLo, reg::kSlotStartHi, reg::kSlotPeriod, reg::kSlotCorr, reg::kSlotJitterSeed};
  for (uint32_t r : config_regs) {
    uint32_t before = b.expect_read(r, false, "slot register");
    b.expect_write(r, before ^ 0x5A, true, "slot register write while on");
    expect_errors(b, reg::kErrSlotRefused, "slot register write while on");
    uint32_t after = b.expect_read(r, false, "slot register");
    if (after != before) b.fail("slot register 0x%03x changed from 0x%08x to 0x%08x while on", r, before, after);
  }
  uint32_t ctrl = b.slot_ctrl_value(good);
  b.expect_write(reg::kSlotCtrl, ctrl, false, "SLOT_CTRL rewrite with the same jitter");
  expect_errors(b, 0, "SLOT_CTRL rewrite with the same jitter");
  b.expect_write(reg::kSlotCtrl, ctrl ^ (1u << 8), true, "SLOT_CTRL with another jitter width");
  expect_errors(b, reg::kErrSlotRefused, "SLOT_CTRL with another jitter width");
  b.expect_write(reg::kSlotCtrl, ctrl & ~reg::kSlotJitter, true, "SLOT_CTRL with the jitter cleared");
  expect_errors(b, reg::kErrSlotRefused, "SLOT_CTRL with the jitter cleared");
  if (b.expect_read(reg::kSlotCtrl, false, "SLOT_CTRL") != ctrl) b.fail("SLOT_CTRL changed by a refused write");
  b.check_slot_next("after refused writes");

  std::printf("  TIME_LOAD while the timer runs and the transmitter is idle\n");
  b.load_time(0x123456780, false);
  expect_errors(b, reg::kErrTimeLoadBusy, "TIME_LOAD with the slot timer on");

  // Queue a slot frame behind an at-time frame, which holds the timer on until it is decided
  std::printf("  disable with a slot frame queued, then once it is decided\n");
  al::Desc a = base_desc();
  a.psdu_len = 20;
  int first = push_exact(b, a, distance_for(a, 200, 0, 0));
  al::Desc s = slot_desc();
  s.buffer = 1;
  uint64_t a_chips = frame_chip_count(a);
  s.slot_offset = static_cast<uint32_t>((a_chips + 2500 * 5 / 4) * 64 + al::frame_span_units(s) + 2 * 200000);
  b.push(s);
  b.slot_disable(false);
  expect_errors(b, reg::kErrSlotRefused, "disable with a slot frame queued");
  if (!(b.status() & reg::kStatusSlotOn)) b.fail("refused disable turned the timer off");
  b.run_until(chip_cycle(b.frame(first), 200, 0, a_chips - 1) + 100);
  b.slot_disable(true);
  b.check_slot_next("after disable");
  if (b.status() & reg::kStatusSlotOn) b.fail("STATUS shows SLOT_ON after disable");
  settle(b);

  std::printf("  slot push with the timer off\n");
  b.push(slot_desc(), true);
  expect_errors(b, reg::kErrPushInvalid, "slot push with the timer off");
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
      {"reset_owned_write", test_reset_owned_write, "design review row 5"},
      {"reset_other_slave", test_reset_other_slave, "design review row 5"},
      {"reset_wait_read", test_reset_wait_read, "design review row 5"},
      {"reset_wait_buffer", test_reset_wait_buffer, "design review row 5"},
      {"sqnr_frame", [build](Bench& b) { test_sqnr_frame(b, build + "/sqnr_frame.txt"); }, ""},
      {"bus", test_bus, "design review row 9"},
      {"irq", test_irq, ""},
      {"record_latency", test_record_latency, ""},
      {"meeting_requests", test_meeting_requests, ""},
      {"registers", test_registers, ""},
      {"sts_modes", test_sts_modes, ""},
      {"sts_long_preamble", test_sts_long_preamble, ""},
      {"sts_blink", test_sts_blink, ""},
      {"sts_wrap", test_sts_wrap, ""},
      {"sts_lane4_phase15", test_sts_lane4_phase15, ""},
      {"sts_abort", test_sts_abort, ""},
      {"sts_back_to_back", test_sts_back_to_back, "design review row 3"},
      {"sts_key_change", test_sts_key_change, ""},
      {"reset_sts", test_reset_sts, "design review row 5"},
      {"slot_enable", test_slot_enable, ""},
      {"slot_drift", test_slot_drift, "design review row 6"},
      {"slot_candidates", test_slot_candidates, ""},
      {"slot_wrap", test_slot_wrap, ""},
      {"slot_refused", test_slot_refused, ""},
  };
}
