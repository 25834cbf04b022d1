// Poll response tests

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

using namespace tb;

constexpr uint64_t kWrap = uint64_t{1} << 40;
constexpr int kRandomCases = 4;
constexpr int kRandomOutcomes = 72;

al::Desc response_desc() {
  al::Desc d = base_desc();
  d.timing = al::kResponse;
  d.psdu_len = 24;
  d.auto_hdr = true;
  d.resp_enable = true;
  d.resp_offset = 5;
  return d;
}

uint64_t lead_units(const al::Desc& d) { return static_cast<uint64_t>(al::kLeadFixed + max_lead(d)) * 80; }

// Decision cycle of a response at the head of an idle transmitter, from its outcome's cycle
uint64_t decision_after(uint64_t outcome) { return outcome + kPollArmLatency + kDecideLatency; }

// Reply delay that puts T_first slack units past the late rule's edge, with every enable low
uint64_t reply_delay(Bench& b, const al::Desc& d, uint64_t outcome, uint64_t t_p, int64_t slack) {
  uint64_t t_dec = b.time_at(decision_after(outcome));
  return (t_dec + lead_units(d) + static_cast<uint64_t>(slack) + al::frame_span_units(d) + d.antd - t_p) & kMask;
}

// Poll time that does the same for a reply delay already pushed
uint64_t trigger_time(Bench& b, const al::Desc& d, uint64_t outcome, int64_t slack) {
  uint64_t t_dec = b.time_at(decision_after(outcome));
  return (t_dec + lead_units(d) + static_cast<uint64_t>(slack) + al::frame_span_units(d) + d.antd - d.sched_time) & kMask;
}

struct Outcome {
  int after = 3;        // cycles from the push's data phase
  bool match = true;
  uint64_t backdate = 0;  // T_p this far before the outcome's own time
  int64_t slack = 0;    // units past the least on-time delay
  int cfo = 0;
};

// Push a response on an idle transmitter, with D chosen from its planned outcome
int push_response(Bench& b, al::Desc d, const Outcome& o, Expect expect, uint64_t* poll_time = nullptr) {
  if (!b.bench_idle()) b.fail("response pushed on a busy transmitter");
  b.stage(d);
  uint64_t data_cycle = b.cycle() + 5;
  uint64_t outcome = data_cycle + static_cast<uint64_t>(o.after);
  uint64_t t_p = (b.time_at(outcome) - o.backdate) & kMask;
  if (poll_time) *poll_time = t_p;
  d.sched_time = reply_delay(b, d, outcome, t_p, o.slack);
  b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
  b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
  b.poll_at(outcome, o.match, t_p, o.cfo);
  int id = b.push_staged(d);
  if (id < 0) return id;
  if (b.frame(id).push_cycle != data_cycle)
    b.fail("response push data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(b.frame(id).push_cycle),
           static_cast<unsigned long long>(data_cycle));
  b.frame(id).expect = expect;
  return id;
}

// Push a response that a cancel ends 150 cycles later, and give the cycle of its NO_POLL record (0 if refused)
uint64_t push_cancelled(Bench& b, const al::Desc& d) {
  Outcome o;
  o.after = 150;
  o.match = false;
  int id = push_response(b, d, o, Expect::kNoPoll);
  if (id < 0) return 0;
  return decision_after(b.frame(id).push_cycle + static_cast<uint64_t>(o.after)) + 1;
}

// Reads of one register with data phases in two consecutive cycles
std::pair<uint32_t, uint32_t> read_twice(Bench& b, uint64_t data_cycle, uint32_t address, const char* what) {
  if (b.cycle() + 1 > data_cycle) {
    b.fail("%s: reads planned for cycle %llu, which has passed", what, static_cast<unsigned long long>(data_cycle));
    return {0, 0};
  }
  b.idle(data_cycle - 1 - b.cycle());
  std::vector<Beat> beats = {read_beat(address), read_beat(address)};
  b.transfer(beats);
  for (size_t k = 0; k < 2; k++) {
    if (beats[k].error) b.fail("%s: read got ERROR", what);
    if (beats[k].data_cycle != data_cycle + k)
      b.fail("%s: read data phase in cycle %llu, planned %llu", what, static_cast<unsigned long long>(beats[k].data_cycle),
             static_cast<unsigned long long>(data_cycle + k));
  }
  return {beats[0].rdata, beats[1].rdata};
}

uint32_t queue_count(Bench& b) { return b.expect_read(reg::kQueueStatus, false, "QUEUE_STATUS") & 7; }

void expect_status_bit(Bench& b, uint32_t bit, bool set, const char* what) {
  uint32_t st = b.status();
  if (((st & bit) != 0) != set) b.fail("%s: STATUS 0x%08x, bit 0x%x expected %d", what, st, bit, set ? 1 : 0);
}

// Random response descriptor over every mode
al::Desc random_desc(std::mt19937_64& rng) {
  auto below = [&](uint64_t n) { return static_cast<int>(rng() % n); };
  al::Desc d = base_desc();
  d.timing = al::kResponse;
  d.sym_len = below(3);
  d.burst_mode = below(2);
  int pick = below(100);
  d.preamble_len = pick < 70 ? 16 + below(49) : pick < 95 ? 65 + below(192) : 257 + below(768);
  d.code_index = below(18);
  d.sfd = static_cast<uint8_t>(1 + below(255));
  int sts = below(5);
  if (sts >= 3) sts = 0;
  if (sts) set_sts(d, sts, below(3), static_cast<uint32_t>(rng()));
  d.shape = below(2);
  d.gain = below(64);
  d.antd = below(4) == 0 ? 0 : static_cast<uint16_t>(rng());
  d.scr_seed = static_cast<uint16_t>(1 + below(0x7FFF));
  d.tag_id = static_cast<uint16_t>(rng());
  d.buffer = below(2);
  for (int e = 0; e < 3; e++) {
    d.lead[static_cast<size_t>(e)] = static_cast<uint16_t>(below(4) == 0 ? below(2000) : below(200));
    d.lag[static_cast<size_t>(e)] = static_cast<uint16_t>(below(100));
  }

  // PSDU with a block at any legal offset, or none
  d.auto_hdr = below(2);
  int first = d.auto_hdr ? 3 : 0;
  d.resp_enable = below(4) != 0;
  if (d.resp_enable) {
    d.psdu_len = first + 14 + below(d.sym_len == 0 ? 30 : 60);
    d.resp_offset = first + below(static_cast<uint64_t>(d.psdu_len - first - 13));
  } else {
    d.psdu_len = below(5) == 0 ? 0 : first + 2 + below(40);
    d.resp_offset = below(1024);
  }
  return d;
}

// Random triggers, cancels and late responses, a third of them with the 40-bit wrap inside the frame
void random_responses(Bench& b, uint64_t seed) {
  std::mt19937_64 rng(seed);
  b.set_poll_noise(true);
  fill_buffer(b, 0, static_cast<uint32_t>(seed));
  fill_buffer(b, 1, static_cast<uint32_t>(seed >> 8) + 1);
  int on_time = 0;
  int late = 0;
  int cancels = 0;
  int wraps = 0;
  int wraps_after_poll = 0;
  int wraps_in_frame = 0;
  for (int k = 0; k < kRandomOutcomes; k++) {
    al::Desc d = random_desc(rng);
    Outcome o;
    o.after = 1 + static_cast<int>(rng() % 64);
    o.match = k % 9 != 4;
    o.backdate = rng() % 4 == 0 ? rng() % (uint64_t{1} << 30) : rng() % (uint64_t{1} << 22);
    int pick = static_cast<int>(rng() % 100);
    o.slack = pick < 30 ? 0 : pick < 38 ? -1 - static_cast<int64_t>(rng() % 3000) : static_cast<int64_t>(rng() % (1u << 16));
    o.cfo = static_cast<int>(rng() % 4096) - 2048;
    if (k % 11 == 0) o.cfo = k % 2 ? 2047 : -2048;

    // Load the time so that 2^40 falls between T_p and the end of the frame
    if (k % 3 == 1) {
      uint64_t before = 80 * (rng() % (80 + static_cast<uint64_t>(o.after))) + rng() % (al::airtime_units(d) + 1);
      b.load_time((kWrap - before) & kMask, true);
      wraps++;
    }
    Expect expect = !o.match ? Expect::kNoPoll : o.slack < 0 ? Expect::kLate : Expect::kSent;
    uint64_t t_p = 0;
    int id = push_response(b, d, o, expect, &t_p);
    if (id < 0) continue;

    // Count where 2^40 falls: between T_p and the end of the frame, or inside the frame
    if (o.match && o.slack >= 0) {
      uint64_t delay = b.frame(id).d.sched_time;
      uint64_t first = t_p + delay - d.antd - al::frame_span_units(d);
      uint64_t last = first + al::airtime_units(d);
      wraps_after_poll += last >= kWrap;
      wraps_in_frame += first < kWrap && last >= kWrap;
    }
    settle(b);
    if (!o.match) cancels++;
    else if (o.slack < 0) late++;
    else on_time++;
    if ((k + 1) % 12 == 0)
      std::printf("  %d outcomes: %d triggers on time, %d late, %d cancels, %d time loads before the wrap\n", k + 1,
                  on_time, late, cancels, wraps);
  }
  b.set_poll_noise(false);
  std::printf("  seed %llu: %d triggers on time, %d late, %d cancels; on time with 2^40 after T_p %d, inside the frame %d\n",
              static_cast<unsigned long long>(seed), on_time, late, cancels, wraps_after_poll, wraps_in_frame);
  if (wraps_in_frame == 0) b.fail("no response frame across the 40-bit wrap");
}

// On time with no unit to spare, LATE one unit below
void test_boundary(Bench& b) {
  fill_buffer(b, 0, 301);
  struct Variant {
    uint64_t t_p;
    uint16_t antd;
    uint16_t lead;
    int preamble;
  };
  const Variant variants[] = {{0x0123456789, 0, 0, 16},
                              {kWrap - 3, 0xFFFF, 300, 64},
                              {0x7FFFFFFFFF, 1234, 4095, 16},
                              {5, 40000, 17, 1024}};
  for (const Variant& v : variants) {
    for (int64_t slack : {int64_t{0}, int64_t{-1}}) {
      al::Desc d = response_desc();
      d.antd = v.antd;
      d.lead = {v.lead, static_cast<uint16_t>(v.lead / 2), 0};
      d.preamble_len = v.preamble;
      std::printf("  T_p 0x%010llx, antenna delay %u, lead %u, R %d: slack %lld\n", static_cast<unsigned long long>(v.t_p),
                  v.antd, v.lead, v.preamble, static_cast<long long>(slack));

      // Pin T_p by pushing the delay that meets it
      b.stage(d);
      uint64_t data_cycle = b.cycle() + 5;
      uint64_t outcome = data_cycle + 7;
      d.sched_time = reply_delay(b, d, outcome, v.t_p, slack);
      b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
      b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
      b.poll_at(outcome, true, v.t_p, -77);
      b.expect_write(reg::kIrqStatus, reg::kIrqAll, false, "IRQ_STATUS clear");
      data_cycle = b.cycle() + 1;
      int id = b.push_staged(d);
      if (id < 0) continue;
      if (b.frame(id).push_cycle != data_cycle || outcome <= data_cycle) b.fail("push not in its planned cycle");
      b.frame(id).expect = slack < 0 ? Expect::kLate : Expect::kSent;
      settle(b);
      uint32_t irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
      uint32_t want = slack < 0 ? reg::kIrqDone | reg::kIrqLate : reg::kIrqDone;
      if (irq != want) b.fail("IRQ_STATUS 0x%x, expected 0x%x", irq, want);
    }
  }
}

// A cancel: NO_POLL in the cycle after the decision, nothing emitted, buffer and response state released
void test_cancel(Bench& b) {
  fill_buffer(b, 1, 302);
  fill_buffer(b, 0, 316);
  for (int behind = 0; behind < 2; behind++) {
    std::printf("  cancel%s\n", behind ? " with a frame queued behind" : "");
    b.expect_write(reg::kIrqStatus, reg::kIrqAll, false, "IRQ_STATUS clear");
    al::Desc d = response_desc();
    d.buffer = 1;
    int seq_before = static_cast<int>(b.expect_read(reg::kSeqNext, false, "SEQ_NEXT"));
    uint64_t record = push_cancelled(b, d);
    if (record == 0) return;
    if (behind) {
      al::Desc n = base_desc();
      n.buffer = 0;
      set_first(n, (b.time_at(record) + 4000 * 80) & kMask);
      b.push(n);
    }

    // Before and after the record
    expect_status_bit(b, reg::kStatusResponse, true, "waiting response");
    auto [at, st] = read_twice(b, record, reg::kStatus, "STATUS around the record");
    if (!(at & reg::kStatusResponse) || !(at & reg::kStatusBuf1) || (at & AL_STATUS_RECORDS_MASK) != 0)
      b.fail("STATUS 0x%08x in the NO_POLL record's cycle, expected RESPONSE, buffer 1 owned and no record", at);
    if ((st & reg::kStatusResponse) || (st & reg::kStatusBuf1) || (st & AL_STATUS_RECORDS_MASK) != (1u << AL_STATUS_RECORDS_SHIFT))
      b.fail("STATUS 0x%08x after the NO_POLL record, expected one record, buffer 1 free and RESPONSE clear", st);
    uint32_t irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
    if (irq != reg::kIrqDone) b.fail("IRQ_STATUS 0x%x after NO_POLL, expected DONE alone", irq);
    int seq_after = static_cast<int>(b.expect_read(reg::kSeqNext, false, "SEQ_NEXT"));
    if (seq_after != ((seq_before + 1 + behind) & 0xFF))
      b.fail("SEQ_NEXT %d after NO_POLL, expected %d", seq_after, (seq_before + 1 + behind) & 0xFF);
    b.expect_write(reg::kTxBuf1, 0x5A5A5A5A, false, "buffer 1 write after NO_POLL");
    mirror_write(b, 1, 0, 0x5A5A5A5A, 0xF);
    settle(b);
  }

  // A late frame after a cancelled response keeps its LATE record, though the latch still holds the cancel
  std::printf("  late frame after a cancelled response\n");
  {
    uint64_t record = push_cancelled(b, response_desc());
    if (record == 0) return;
    if (b.cycle() < record + 2) b.idle(record + 2 - b.cycle());
    al::Desc late = base_desc();
    late.buffer = 0;
    set_first(late, (b.time_at(b.cycle()) - 1000 * 80) & kMask);
    int late_id = b.push(late);
    if (late_id < 0) return;
    b.frame(late_id).expect = Expect::kLate;
    settle(b);
  }

  // A second response pushed in the cycle the first one's record is written is refused, the next push is taken
  std::printf("  response pushed in the cycle of its predecessor's NO_POLL record\n");
  uint64_t record = push_cancelled(b, response_desc());
  if (record == 0) return;
  al::Desc second = response_desc();
  second.buffer = 1;
  second.sched_time = 700000;
  b.stage(second);
  if (b.cycle() + 1 > record) {
    b.fail("staging ran past the record's cycle");
    return;
  }
  b.idle(record - 1 - b.cycle());
  b.push_staged(second, true);
  if (b.last_beat().data_cycle - 1 != record)
    b.fail("refused push performed in cycle %llu, planned %llu", static_cast<unsigned long long>(b.last_beat().data_cycle - 1),
           static_cast<unsigned long long>(record));
  int taken = b.push_staged(second);
  if (taken < 0) return;
  b.poll_at(b.cycle() + 20, true, trigger_time(b, second, b.cycle() + 20, 900), 44);
  b.frame(taken).expect = Expect::kSent;
  expect_errors(b, reg::kErrResponseBusy, "response push in the record's cycle");
  settle(b);
}

// Outcomes in the push's own cycle, before it, and after the latched one
void test_latch(Bench& b) {
  fill_buffer(b, 0, 303);
  struct Variant {
    const char* name;
    bool early_match;
    int early;  // cycles before the push's data phase, 0 for its own cycle
    bool first_match;
  };
  const Variant variants[] = {{"cancel in the push cycle, then a trigger", false, 0, true},
                              {"trigger in the push cycle, then a cancel", true, 0, false},
                              {"trigger a cycle before the push, then a cancel", true, 1, false},
                              {"cancel before the push, then a trigger", false, 4, true}};
  for (const Variant& v : variants) {
    std::printf("  %s\n", v.name);
    b.set_poll_noise(true);
    al::Desc d = response_desc();
    b.stage(d);
    uint64_t data_cycle = b.cycle() + 5;
    uint64_t outcome = data_cycle + 1;
    uint64_t t_p = (b.time_at(outcome) - 123456) & kMask;
    d.sched_time = reply_delay(b, d, outcome, t_p, 333);
    b.poll_at(data_cycle - static_cast<uint64_t>(v.early), v.early_match, (t_p + 999) & kMask, 5);
    b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
    b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
    b.poll_at(outcome, v.first_match, t_p, -5);

    // Later outcomes, some while the response is on the air
    b.poll_at(outcome + 1, !v.first_match, (t_p + 80) & kMask, 100);
    b.poll_at(outcome + 2, true, (t_p + 160) & kMask, 101);
    b.poll_at(outcome + 5, false, 0, 0);
    b.poll_at(outcome + 3000, true, (t_p + 1) & kMask, 102);
    int id = b.push_staged(d);
    if (id < 0) continue;
    if (b.frame(id).push_cycle != data_cycle) b.fail("push not in its planned cycle");
    b.frame(id).expect = v.first_match ? Expect::kSent : Expect::kNoPoll;
    settle(b);
    b.set_poll_noise(false);
  }

  // An outcome between two responses belongs to neither
  std::printf("  outcome between two responses\n");
  Outcome o;
  o.after = 9;
  o.slack = 800;
  push_response(b, response_desc(), o, Expect::kSent);
  settle(b);
  b.poll_at(b.cycle() + 3, false, 0, 0);
  b.idle(10);
  push_response(b, response_desc(), o, Expect::kSent);
  settle(b);
}

// A second response is refused while one is queued or armed, after the full and invalid checks
void test_busy(Bench& b) {
  fill_buffer(b, 0, 304);
  fill_buffer(b, 1, 305);
  al::Desc r = response_desc();
  r.sched_time = 3000000;
  b.stage(r);
  std::vector<Beat> beats = {write_beat(reg::kDescPush, 1), read_beat(reg::kStatus)};
  uint32_t before = b.expect_read(reg::kStatus, false, "STATUS");
  int first = b.push_staged_with(r, beats);
  if (first < 0) return;
  if (before & reg::kStatusResponse) b.fail("STATUS 0x%08x before the response push", before);
  if (!(beats[1].rdata & reg::kStatusResponse) || beats[1].data_cycle != b.frame(first).push_cycle + 1)
    b.fail("STATUS 0x%08x in cycle %llu, the cycle after the response push, expected RESPONSE", beats[1].rdata,
           static_cast<unsigned long long>(beats[1].data_cycle));
  uint64_t outcome = b.frame(first).push_cycle + 1500;

  // Push checks in their order
  expect_status_bit(b, reg::kStatusResponse, true, "response queued");
  al::Desc second = response_desc();
  second.buffer = 1;
  b.stage(second);
  b.push_staged(second, true);
  expect_errors(b, reg::kErrResponseBusy, "second response");
  second.sfd = 0;
  b.stage(second);
  b.push_staged(second, true);
  expect_errors(b, reg::kErrPushInvalid, "invalid second response");
  if (queue_count(b) != 1) b.fail("queue count changed by refused pushes");

  // Three frames behind the response, due after it
  uint64_t t_first = b.time_at(decision_after(outcome)) + lead_units(r) + 500;
  uint64_t after = (t_first + al::airtime_units(r) + 40000) & kMask;
  for (int k = 0; k < 3; k++) {
    al::Desc n = base_desc();
    n.buffer = k % 2;
    n.psdu_len = 10 + k;
    set_first(n, after);
    after = (after + al::airtime_units(n) + 30000) & kMask;
    b.push(n);
  }
  second.sfd = 0x33;
  b.stage(second);
  b.push_staged(second, true);
  expect_errors(b, reg::kErrPushFull, "response to a full queue");
  second.sfd = 0;
  b.stage(second);
  b.push_staged(second, true);
  expect_errors(b, reg::kErrPushFull, "invalid response to a full queue");
  if (queue_count(b) != 4) b.fail("queue count changed by refused pushes");
  if (b.cycle() + 20 > outcome) b.fail("register traffic ran past the planned outcome");

  // Trigger the first response
  b.poll_at(outcome, true, trigger_time(b, r, outcome, 500), 321);
  settle(b);
  expect_status_bit(b, reg::kStatusResponse, false, "after the response's record");

  // A new response is taken once the first has its record
  Outcome o;
  o.after = 4;
  o.match = false;
  push_response(b, response_desc(), o, Expect::kNoPoll);
  settle(b);
}

// Repeated-frame mode refuses a response, and D_RESPONSE.ENABLE needs response mode
void test_refused_modes(Bench& b) {
  fill_buffer(b, 0, 306);
  std::printf("  response in repeated-frame mode\n");
  b.expect_write(reg::kTestRepeat, 4000000, false, "TEST_REPEAT");
  b.expect_write(reg::kTestCtrl, reg::kModeRepeat, false, "TEST_CTRL enter");
  al::Desc r = response_desc();
  r.sched_time = 500000;
  b.stage(r);
  b.set_push_waits(kRepeatPushWait);
  b.push_staged(r, true);
  b.set_push_waits(0);
  expect_errors(b, reg::kErrPushInvalid, "response in repeated-frame mode");
  r.resp_enable = false;
  b.stage(r);
  b.set_push_waits(kRepeatPushWait);
  b.push_staged(r, true);
  b.set_push_waits(0);
  expect_errors(b, reg::kErrPushInvalid, "response without block in repeated-frame mode");
  b.expect_write(reg::kTestCtrl, 0, false, "TEST_CTRL leave");
  b.idle(8);
  if (queue_count(b) != 0) b.fail("a refused response reached the queue");
  expect_status_bit(b, reg::kStatusResponse, false, "after the refused responses");

  std::printf("  response block outside response mode\n");
  for (int timing : {al::kImmediate, al::kAtTime}) {
    al::Desc d = base_desc();
    d.timing = timing;
    d.psdu_len = 30;
    d.resp_enable = true;
    d.resp_offset = 4;
    set_first(d, b.now_time() + 100000);
    b.push(d, true);
    expect_errors(b, reg::kErrPushInvalid, "block outside response mode");
  }

  // The same response is taken once the mode is left
  std::printf("  response after leaving the mode\n");
  Outcome o;
  o.after = 12;
  o.slack = 5;
  push_response(b, response_desc(), o, Expect::kSent);
  settle(b);
}

// The block at the last legal offset and one past it, with and without the header
void test_block_limits(Bench& b) {
  fill_buffer(b, 0, 307);
  fill_buffer(b, 1, 308);
  struct Variant {
    const char* name;
    int psdu;
    bool header;
    int offset;
    bool valid;
  };
  const Variant variants[] = {{"offset 0, no header, shortest PSDU", 14, false, 0, true},
                              {"PSDU one byte short", 13, false, 0, false},
                              {"last legal offset", 40, false, 26, true},
                              {"one byte into the FCS", 40, false, 27, false},
                              {"first offset after the header", 40, true, 3, true},
                              {"over the header's last byte", 40, true, 2, false},
                              {"over the header's first byte", 40, true, 0, false},
                              {"header, last legal offset", 40, true, 26, true},
                              {"header, one byte into the FCS", 40, true, 27, false},
                              {"longest PSDU, one past", 1023, false, 1010, false},
                              {"offset 1023", 1023, true, 1023, false},
                              {"blink with a block", 0, false, 0, false},
                              {"blink without a block", 0, false, -1, true},
                              {"longest PSDU with header, last legal offset", 1023, true, 1009, true},
                              {"longest PSDU, last legal offset", 1023, false, 1009, true}};
  for (const Variant& v : variants) {
    std::printf("  %s: PSDU %d, header %d, offset %d\n", v.name, v.psdu, v.header ? 1 : 0, v.offset);
    al::Desc d = response_desc();
    d.psdu_len = v.psdu;
    d.auto_hdr = v.header;
    d.resp_enable = v.offset >= 0;
    d.resp_offset = std::max(v.offset, 0);
    d.buffer = v.psdu % 2;
    if (al::desc_valid(d, true) != v.valid) b.fail("the model's push check disagrees on '%s'", v.name);
    if (!v.valid) {
      d.sched_time = 100000;
      b.stage(d);
      b.push_staged(d, true);
      expect_errors(b, reg::kErrPushInvalid, v.name);
      continue;
    }
    Outcome o;
    o.after = 2;
    o.slack = 16 * (v.psdu % 5) + v.psdu % 16;
    o.backdate = 987654;
    o.cfo = -v.psdu;
    push_response(b, d, o, Expect::kSent);
    settle(b);
  }
}

// Frames queued behind a response keep their order, with its outcome before and after it reaches the head
void test_queue_order(Bench& b) {
  fill_buffer(b, 0, 309);
  fill_buffer(b, 1, 310);
  for (int variant = 0; variant < 4; variant++) {
    const char* names[] = {"trigger while the response waits behind a frame", "trigger with the response at the head",
                           "cancel with the response at the head", "trigger due before the frame ahead ends"};
    std::printf("  %s\n", names[variant]);
    al::Desc a = base_desc();
    a.psdu_len = 30;
    int id_a = push_exact(b, a, distance_for(a, 20, 1, 3));
    if (id_a < 0) return;
    LastPulse last = last_pulse(b, id_a, b.seq_next());
    uint64_t a_end = last.time + 64 * (last.zeros_after + 8);

    // Response, due well after A, then two frames due after the response
    al::Desc r = response_desc();
    r.buffer = 1;
    r.preamble_len = 32;
    r.sched_time = 2500000;
    uint64_t r_first = (variant == 3 ? a_end - 64 * 1000 : a_end + 200000) & kMask;
    b.stage(r);
    int id_r = b.push_staged(r);
    if (id_r < 0) return;
    uint64_t next = (r_first + al::airtime_units(r) + 60000) & kMask;
    std::vector<int> behind;
    for (int k = 0; k < 2; k++) {
      al::Desc n = base_desc();
      n.psdu_len = 8 + 3 * k;
      n.buffer = k;
      set_first(n, next);
      next = (next + al::airtime_units(n) + 60000) & kMask;
      behind.push_back(b.push(n));
    }

    // The outcome in the middle of A, or after it with the queue checked while the response waits
    uint64_t a_end_cycle = b.frame(id_a).push_cycle + (((a_end - b.time_at(b.frame(id_a).push_cycle)) & kMask) / 80);
    uint64_t outcome = variant == 0 || variant == 3 ? a_end_cycle - 2000 : a_end_cycle + 800;
    if (variant == 1 || variant == 2) {
      b.idle(a_end_cycle + 400 - b.cycle());
      if (queue_count(b) != 3) b.fail("queue count while the response waits, expected 3");
      expect_status_bit(b, reg::kStatusBusy, true, "waiting response");
    }
    bool match = variant != 2;
    uint64_t t_p = (r_first + al::frame_span_units(r) + r.antd - r.sched_time) & kMask;
    b.poll_at(outcome, match, t_p, 66);
    b.frame(id_r).expect = !match ? Expect::kNoPoll : variant == 3 ? Expect::kLate : Expect::kSent;
    settle(b);
  }
}

// Abort and flush with a response waiting, armed, or armed and cancelled
void test_abort_flush(Bench& b) {
  fill_buffer(b, 0, 311);
  fill_buffer(b, 1, 312);

  // Abort with the response waiting keeps it
  std::printf("  abort with the response waiting\n");
  al::Desc r = response_desc();
  r.sched_time = 1000000;
  b.stage(r);
  int id = b.push_staged(r);
  if (id < 0) return;
  b.idle(20);
  b.abort();
  uint64_t outcome = b.abort_cycle() + kAbortHold + 100;
  b.idle(outcome - 50 - b.cycle());
  if (queue_count(b) != 1) b.fail("abort dropped the waiting response");
  b.poll_at(outcome, true, trigger_time(b, r, outcome, 2000), 12);
  b.frame(id).expect = Expect::kSent;
  settle(b);

  // An outcome latched behind an armed frame is kept by an abort of that frame
  std::printf("  abort of the frame ahead, outcome already latched\n");
  al::Desc a = base_desc();
  a.psdu_len = 60;
  a.sym_len = al::kSym512;
  int id_a = push_exact(b, a, distance_for(a, 30, 0, 0));
  if (id_a < 0) return;
  b.stage(r);
  int id_r = b.push_staged(r);
  if (id_r < 0) return;
  outcome = b.cycle() + 50;
  b.poll_at(outcome, true, trigger_time(b, r, outcome + 400, 30000), -3);
  b.idle(300);
  b.abort();
  b.frame(id_a).expect = Expect::kAborted;
  b.frame(id_r).expect = Expect::kSent;
  b.frame(id_r).arm_lo = static_cast<int64_t>(b.abort_cycle() + kAbortHold);
  b.frame(id_r).arm_hi = static_cast<int64_t>(b.abort_cycle() + kAbortHold + 2);
  settle(b);

  // Flush drops the waiting response, ends its state and ignores its outcome
  std::printf("  flush with the response waiting\n");
  b.stage(r);
  id = b.push_staged(r);
  if (id < 0) return;
  b.frame(id).expect = Expect::kFlushed;
  b.idle(10);
  b.flush();
  b.idle(3);
  expect_status_bit(b, reg::kStatusResponse, false, "after the flush");
  b.poll_at(b.cycle() + 5, true, 0x1234, 0);
  b.idle(200);
  if (!b.seen().empty()) b.fail("a flushed response was sent");
  settle(b);
  Outcome o;
  o.after = 6;
  o.slack = 100;
  push_response(b, response_desc(), o, Expect::kSent);
  settle(b);

  // Flush applied in the response's arm cycle: the response is armed, the frame behind it flushed
  std::printf("  flush in the arm cycle of a response\n");
  o.after = 120;
  o.slack = 2000;
  id = push_response(b, response_desc(), o, Expect::kSent);
  if (id < 0) return;
  uint64_t arm = b.frame(id).push_cycle + 120 + kPollArmLatency;
  al::Desc n = base_desc();
  n.buffer = 1;
  set_first(n, b.now_time() + 3000000);
  int behind = b.push(n);
  if (behind >= 0) b.frame(behind).expect = Expect::kFlushed;
  if (b.cycle() + 1 > arm) {
    b.fail("pushes ran past the arm cycle");
    return;
  }
  b.idle(arm - 2 - b.cycle());
  b.flush();
  if (b.last_beat().data_cycle + 1 != arm)
    b.fail("flush applied in cycle %llu, planned %llu", static_cast<unsigned long long>(b.last_beat().data_cycle + 1),
           static_cast<unsigned long long>(arm));
  settle(b);

  // Abort of an armed response in its preamble
  std::printf("  abort of a response on the air\n");
  al::Desc longer = response_desc();
  longer.preamble_len = 256;
  o.after = 3;
  o.slack = 1200;
  id = push_response(b, longer, o, Expect::kAborted);
  if (id < 0) return;
  b.idle(decision_after(b.frame(id).push_cycle + 3) + al::kLeadFixed + 3000 - b.cycle());
  b.abort();
  settle(b);

  // Abort between the arm and the decision, of a trigger and of a cancel
  for (int match = 1; match >= 0; match--) {
    std::printf("  abort of a %s between its arm and its decision\n", match ? "trigger" : "cancel");
    o.after = 10;
    o.match = match;
    o.slack = 500;
    id = push_response(b, response_desc(), o, Expect::kAborted);
    if (id < 0) return;
    uint64_t arm = b.frame(id).push_cycle + 10 + kPollArmLatency;
    b.idle(arm - b.cycle());
    b.abort();
    if (b.abort_cycle() <= arm || b.abort_cycle() >= arm + kDecideLatency)
      b.fail("abort applied in cycle %llu, outside the arm %llu and the decision",
             static_cast<unsigned long long>(b.abort_cycle()), static_cast<unsigned long long>(arm));
    settle(b);
  }
}

// TIME_LOAD is refused while a response waits
void test_time_load(Bench& b) {
  fill_buffer(b, 0, 313);
  al::Desc r = response_desc();
  r.sched_time = 1000000;
  b.stage(r);
  int id = b.push_staged(r);
  if (id < 0) return;
  b.idle(5);
  b.load_time(0xFFFFFFF000, false);
  expect_errors(b, reg::kErrTimeLoadBusy, "TIME_LOAD with a response waiting");
  b.frame(id).expect = Expect::kFlushed;
  b.flush();
  settle(b);
  b.load_time(0xFFFFFFF000, true);
  Outcome o;
  o.after = 8;
  o.slack = 77;
  push_response(b, response_desc(), o, Expect::kSent);
  settle(b);
}

// Reset with a response waiting, with one on the air, and a push in the first cycle after each
void test_reset(Bench& b) {
  fill_buffer(b, 0, 314);
  for (int on_air = 0; on_air < 2; on_air++) {
    std::printf("  reset with a response %s\n", on_air ? "on the air" : "waiting");
    al::Desc r = response_desc();
    r.preamble_len = 128;
    Outcome o;
    o.after = 5;
    o.slack = 300;
    int id;
    if (on_air) {
      id = push_response(b, r, o, Expect::kSent);
      if (id < 0) return;
      b.idle(decision_after(b.frame(id).push_cycle + 5) + 2000 - b.cycle());
    } else {
      r.sched_time = 900000;
      b.stage(r);
      id = b.push_staged(r);
      al::Desc n = base_desc();
      set_first(n, b.now_time() + 2000000);
      b.push(n);
      b.idle(40);
    }

    // The held push acts on the reset staging values, and no response state is left
    std::vector<Beat> beats = {write_beat(reg::kDescPush, 1), read_beat(reg::kError), read_beat(reg::kStatus)};
    b.reset_with_transfers(3, beats);
    expect_first_after_reset(b, beats, "push held over reset");
    if (!beats[0].error) b.fail("push held over reset got OKAY");
    if (beats[1].rdata != reg::kErrPushInvalid) b.fail("ERROR 0x%03x after the held push, expected PUSH_INVALID", beats[1].rdata);
    if (beats[2].rdata != 0) b.fail("STATUS 0x%08x after reset, expected 0", beats[2].rdata);
    b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
    b.poll_at(b.cycle() + 2, true, 0x55, 1);
    b.idle(20);
    b.check_batch();

    // A response works after the reset
    fill_buffer(b, 0, 315);
    push_response(b, response_desc(), o, Expect::kSent);
    settle(b);
  }
}

}  // namespace

std::vector<Test> response_tests(const std::string& /*build*/) {
  std::vector<Test> tests = {
      {"response_boundary", test_boundary, ""},
      {"response_cancel", test_cancel, ""},
      {"response_latch", test_latch, ""},
      {"response_busy", test_busy, ""},
      {"response_refused_modes", test_refused_modes, ""},
      {"response_block_limits", test_block_limits, ""},
      {"response_queue_order", test_queue_order, ""},
      {"response_abort_flush", test_abort_flush, ""},
      {"response_time_load", test_time_load, ""},
      {"response_reset", test_reset, ""},
  };
  for (int k = 1; k <= kRandomCases; k++) {
    uint64_t seed = 7000 + static_cast<uint64_t>(k);
    tests.push_back({"response_random_" + std::to_string(k), [seed](Bench& b) { random_responses(b, seed); }, ""});
  }
  return tests;
}
