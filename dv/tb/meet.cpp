// Top-level cases of requests that meet

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

using namespace tb;

// Bus beats and polls

struct Poll {
  uint64_t cycle;
  uint32_t value;
};

void add_reads(std::vector<Beat>& beats, uint32_t addr, size_t count) {
  for (size_t k = 0; k < count; k++) beats.push_back(read_beat(addr));
}

// Reads of one register in a finished transfer, each with its data-phase cycle
std::vector<Poll> polls_of(Bench& b, const std::vector<Beat>& beats, uint32_t addr) {
  std::vector<Poll> polls;
  for (const Beat& beat : beats) {
    if (beat.write || beat.addr != addr) continue;
    if (beat.error) b.fail("read of 0x%03x got ERROR", addr);
    polls.push_back({beat.data_cycle, beat.rdata});
  }
  return polls;
}

// First cycle of a beat's data phase; an ERROR response adds one low cycle
uint64_t data_start(const Beat& beat) { return beat.data_cycle - static_cast<uint64_t>(beat.waits); }

// A read in data-phase cycle r shows the register as it was in cycle r - lag, with the lag 0 or 1 and fixed by
// the design. Each case finds it from a lone change and then holds every read to it, so that a state change one
// cycle off shows in the polls.
int fit_lag(const std::vector<Poll>& polls, uint32_t mask, const std::function<uint32_t(uint64_t)>& expected) {
  int found = -1;
  for (int lag = 0; lag <= 1; lag++) {
    bool match = !polls.empty();
    for (const Poll& poll : polls) match = match && (poll.value & mask) == expected(poll.cycle - static_cast<uint64_t>(lag));
    if (match) found = found < 0 ? lag : -2;
  }
  return found;
}

int calibrate_lag(Bench& b, const std::vector<Poll>& polls, uint32_t mask, const std::function<uint32_t(uint64_t)>& expected,
                  const char* what) {
  int lag = fit_lag(polls, mask, expected);
  if (lag == -2) b.fail("%s: the polls fit either read lag", what);
  if (lag == -1) {
    std::string text;
    int shown = 0;
    for (const Poll& poll : polls) {
      uint32_t want = expected(poll.cycle);
      if ((poll.value & mask) == want || shown++ >= 6) continue;
      text += " " + std::to_string(poll.cycle) + ":" + std::to_string(poll.value & mask) + "/" + std::to_string(want);
    }
    b.fail("%s: no read lag of 0 or 1 fits the polls (cycle:seen/expected at lag 0%s)", what, text.c_str());
  }
  if (lag >= 0) std::printf("  %s: reads show the state of the %s\n", what, lag ? "cycle before the data phase" : "data-phase cycle");
  return lag;
}

bool check_polls(Bench& b, const std::vector<Poll>& polls, int lag, uint32_t mask,
                 const std::function<uint32_t(uint64_t)>& expected, const char* what) {
  if (lag < 0) return false;
  for (const Poll& poll : polls) {
    uint64_t state = poll.cycle - static_cast<uint64_t>(lag);
    uint32_t want = expected(state);
    if ((poll.value & mask) != want) {
      b.fail("%s: read in cycle %llu gives 0x%x, expected 0x%x (the state of cycle %llu)", what,
             static_cast<unsigned long long>(poll.cycle), poll.value & mask, want, static_cast<unsigned long long>(state));
      return false;
    }
  }
  return true;
}

// A W1C bit that hardware sets in one cycle and a write clears in another, the set winning a shared cycle
struct W1cBit {
  bool initial = true;
  uint64_t set = 0;
  uint64_t clear = 0;

  // Value seen in cycle c, after the events of the cycles before it
  bool at(uint64_t c) const {
    bool value = initial;
    for (uint64_t t : {std::min(set, clear), std::max(set, clear)}) {
      if (t >= c) break;
      if (t == clear) value = false;
      if (t == set) value = true;
    }
    return value;
  }
};

// Staged frame that is late on an idle transmitter: its first chip lies 12,500 cycles in the past
al::Desc late_desc(Bench& b) {
  al::Desc d = base_desc();
  d.psdu_len = 0;
  d.antd = 0x0321;
  set_first(d, (b.now_time() - 1000000) & kMask);
  return d;
}

void check_late(Bench& b, const al::Desc& d, uint64_t push_cycle) {
  uint64_t c_dec = push_cycle + kArmLatency + kDecideLatency;
  if (!al::is_late(d, b.time_at(c_dec), al::AfeState())) b.fail("the model finds the late frame on time");
}

// Push meets arm on a full queue

al::Desc meet_slot_desc(uint16_t antd, int buffer) {
  al::Desc d = base_desc();
  d.timing = al::kAtSlot;
  d.psdu_len = 0;
  d.slot_offset = 0;
  d.antd = antd;
  d.buffer = buffer;
  return d;
}

uint32_t frame_reg(const al::Desc& d) {
  return static_cast<uint32_t>(d.psdu_len) | (static_cast<uint32_t>(d.buffer) << 12) | (d.auto_hdr ? 1u << 16 : 0u);
}

// Four slot frames fill the queue before the slot timer offers its starts, so the head is armed exactly
// SLOT_READY_LATENCY cycles after the enabling write. The head sits on the late boundary for that arm, and the
// three behind it are late in both candidates, so each record names its descriptor by its antenna delay.
void push_meets_arm(Bench& b, int offset) {
  const uint16_t antd[5] = {0x0111, 0x0222, 0x0333, 0x0444, 0x0555};
  al::Desc head = meet_slot_desc(antd[0], 0);
  int64_t boundary = static_cast<int64_t>(al::kLeadFixed + max_lead(head)) * 80;

  // Stage the head and plan its offset for an arm SLOT_READY_LATENCY after the enable
  b.stage(head);
  uint64_t enable_cycle = b.cycle() + 2 + 11;
  int64_t ahead = kSlotEnableLead * 80;
  uint64_t c_arm = enable_cycle + kSlotReadyLatency;
  uint64_t s0 = (b.time_at(enable_cycle) + static_cast<uint64_t>(ahead)) & kMask;
  uint64_t t_dec = b.time_at(c_arm + kDecideLatency);
  head.slot_offset =
      static_cast<uint32_t>((t_dec + static_cast<uint64_t>(boundary) + al::frame_span_units(head) - s0 - head.antd) & kMask);
  b.write(reg::kDSlotOffset, head.slot_offset);
  al::SlotConfig config;
  config.period = kSlotPeriodMin;
  if (!b.slot_enable(config, ahead, true)) return;
  if (b.slot_run().enable_cycle != enable_cycle) b.fail("enabling write off its planned cycle");

  // Push the head, then three late frames, staging each next one behind its push
  std::vector<int> ids;
  std::vector<Beat> beats = {write_beat(reg::kDescPush, 1), write_beat(reg::kDSlotOffset, 0),
                             write_beat(reg::kDAntd, antd[1]),
                             write_beat(reg::kDFrame, frame_reg(meet_slot_desc(antd[1], 1)))};
  ids.push_back(b.push_staged_with(head, beats));
  for (const Beat& beat : beats)
    if (beat.error) b.fail("beat to 0x%03x behind the head push got ERROR", beat.addr);
  for (int k = 1; k < 4; k++) {
    al::Desc d = meet_slot_desc(antd[k], k & 1);
    al::Desc next = meet_slot_desc(antd[k + 1], k == 3 ? 1 : (k + 1) & 1);
    beats = {write_beat(reg::kDescPush, 1)};
    if (k == 3) add_reads(beats, reg::kQueueStatus, 3);
    beats.push_back(write_beat(reg::kDAntd, next.antd));
    beats.push_back(write_beat(reg::kDFrame, frame_reg(next)));
    ids.push_back(b.push_staged_with(d, beats));
    for (const Beat& beat : beats)
      if (beat.error) b.fail("beat to 0x%03x behind push %d got ERROR", beat.addr, k);
  }
  for (int id : ids) {
    if (id < 0) return;
  }
  for (size_t k = 1; k < ids.size(); k++) b.frame(ids[k]).expect = Expect::kLate;

  // Find the read lag from the fourth push, which nothing arms
  uint64_t fourth = beats[0].data_cycle;
  int lag = calibrate_lag(b, polls_of(b, beats, reg::kQueueStatus), 7,
                          [&](uint64_t c) { return c <= fourth ? 3u : 4u; }, "QUEUE_STATUS after the fourth push");
  if (fourth + 20 > c_arm - 1) b.fail("the queue filled too late, in cycle %llu", static_cast<unsigned long long>(fourth));

  // Push once more with its data phase at the arm cycle plus offset, polling QUEUE_STATUS around it
  al::Desc extra = meet_slot_desc(antd[4], 1);
  uint64_t meet = c_arm + static_cast<uint64_t>(offset);
  bool want_taken = offset > 0;
  const size_t before = 6;
  std::vector<Beat> polls_before;
  add_reads(polls_before, reg::kQueueStatus, before);
  std::vector<Beat> push;
  bool taken = false;
  uint64_t push_start = 0;
  if (want_taken) {
    b.idle(meet - before - 2 - b.cycle());
    b.transfer(polls_before);
    push = {write_beat(reg::kDescPush, 1)};
    add_reads(push, reg::kQueueStatus, 6);
    int id = b.push_staged_with(extra, push);
    taken = id >= 0;
    if (taken) b.frame(id).expect = Expect::kLate;
    push_start = data_start(push[0]);
  } else {
    b.idle(meet - before - 1 - b.cycle());
    push = polls_before;
    push.push_back(write_beat(reg::kDescPush, 1));
    add_reads(push, reg::kQueueStatus, 6);
    b.transfer(push);
    taken = !push[before].error;
    push_start = data_start(push[before]);
    polls_before.clear();
  }
  if (push_start != meet)
    b.fail("DESC_PUSH data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(push_start),
           static_cast<unsigned long long>(meet));
  if (taken != want_taken)
    b.fail("push at the arm cycle %+d on a full queue: expected %s, got %s", offset, want_taken ? "OKAY" : "ERROR",
           taken ? "OKAY" : "ERROR");

  // Check the count read in every poll: 4 up to the arm, 3 after it, and one more for a taken push
  std::vector<Poll> polls = polls_of(b, polls_before, reg::kQueueStatus);
  for (const Poll& poll : polls_of(b, push, reg::kQueueStatus)) polls.push_back(poll);
  check_polls(b, polls, lag, 7,
              [&](uint64_t c) {
                uint32_t count = c <= c_arm ? 4u : 3u;
                return count + (taken && c > meet ? 1u : 0u);
              },
              "QUEUE_STATUS around the arm");
  expect_errors(b, want_taken ? 0u : reg::kErrPushFull, "push at the arm cycle");
  uint32_t queued = b.expect_read(reg::kQueueStatus, false, "QUEUE_STATUS") & 7;
  if (queued != (want_taken ? 4u : 3u)) b.fail("queue holds %u after the push, expected %u", queued, want_taken ? 4u : 3u);

  // Check the head's T_r, which an arm one cycle later would move to S_1
  b.wait_quiet(3000000);
  const Frame& first = b.frame(ids[0]);
  uint64_t want_ts = al::t_r_slot(first.d, s0, 0);
  if (!first.have_record || first.record.status != al::kSent || first.record.ts != want_ts)
    b.fail("head frame not SENT on S_0 with T_r 0x%010llx: the arm missed cycle %llu",
           static_cast<unsigned long long>(want_ts), static_cast<unsigned long long>(c_arm));
  std::string shown;
  for (const Record& r : b.records()) {
    const char* name = r.status == al::kSent ? "SENT" : r.status == al::kLate ? "LATE" : "other";
    shown += std::string(shown.empty() ? "" : " ") + name;
  }
  std::printf("  push at arm %+d (cycle %llu): %s, queue %u after it, records %s\n", offset,
              static_cast<unsigned long long>(meet), taken ? "OKAY" : "ERROR", queued, shown.c_str());
  b.check_batch();
  b.slot_disable(true);
}

void test_push_meets_arm(Bench& b) {
  fill_buffer(b, 0, 101);
  fill_buffer(b, 1, 102);
  for (int offset : {-1, 0, 1}) push_meets_arm(b, offset);
}

// TIME_LOAD behind a push

void load_after_push(Bench& b, int timing, int gap) {
  al::Desc d = base_desc();
  d.psdu_len = 0;
  d.timing = timing;
  d.antd = 0x0777;

  // Stage a load value that would make the frame late or move it
  uint64_t value = (b.now_time() + 4000000) & kMask & ~uint64_t{0xF};
  b.expect_write(reg::kTimeLoadLo, static_cast<uint32_t>(value), false, "TIME_LOAD_LO");
  b.expect_write(reg::kTimeLoadHi, static_cast<uint32_t>(value >> 32) & 0xFF, false, "TIME_LOAD_HI");
  b.stage(d);
  uint64_t data_cycle = b.cycle() + 5;
  if (timing == al::kAtTime) {
    uint64_t t_dec = b.time_at(data_cycle + kArmLatency + kDecideLatency);
    set_first(d, (t_dec + static_cast<uint64_t>(distance_for(d, 20, 3, 9))) & kMask);
    b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
    b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
  } else {
    b.idle(4);
  }

  // Push, then TIME_LOAD gap cycles later with STATUS reads between
  std::vector<Beat> beats = {write_beat(reg::kDescPush, 1)};
  add_reads(beats, reg::kStatus, static_cast<size_t>(gap - 1));
  beats.push_back(write_beat(reg::kTimeLoad, 1));
  int id = b.push_staged_with(d, beats);
  if (id < 0) return;
  uint64_t push_cycle = beats[0].data_cycle;
  uint64_t load_cycle = beats.back().data_cycle;
  if (push_cycle != data_cycle)
    b.fail("DESC_PUSH data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(push_cycle),
           static_cast<unsigned long long>(data_cycle));
  if (load_cycle != push_cycle + static_cast<uint64_t>(gap))
    b.fail("TIME_LOAD data phase in cycle %llu, %llu cycles after the push, planned %d",
           static_cast<unsigned long long>(load_cycle), static_cast<unsigned long long>(load_cycle - push_cycle), gap);
  if (beats.back().error) b.fail("TIME_LOAD behind a push got ERROR, expected OKAY");
  expect_errors(b, reg::kErrTimeLoadBusy, "TIME_LOAD behind a push");

  // Read the system time back on the old count
  bool error = false;
  uint32_t lo = b.read(reg::kSystimeLo, &error);
  uint64_t read_cycle = b.last_beat().data_cycle;
  uint32_t hi = b.read(reg::kSystimeHi, &error);
  uint64_t seen = (static_cast<uint64_t>(hi & 0xFF) << 32) | lo;
  if (error || (seen != b.time_at(read_cycle) && seen != b.time_at(read_cycle - 1)))
    b.fail("SYSTIME reads 0x%010llx after the refused load, expected 0x%010llx", static_cast<unsigned long long>(seen),
           static_cast<unsigned long long>(b.time_at(read_cycle)));
  std::printf("  %s frame, TIME_LOAD %d cycle%s after DESC_PUSH (arm in cycle %llu, load in %llu): ignored\n",
              timing == al::kAtTime ? "at-time" : "immediate", gap, gap == 1 ? "" : "s",
              static_cast<unsigned long long>(push_cycle + kArmLatency), static_cast<unsigned long long>(load_cycle));
  b.frame(id).expect = Expect::kSent;
  settle(b);
}

void test_time_load_meets_push(Bench& b) {
  fill_buffer(b, 0, 103);
  load_after_push(b, al::kAtTime, 1);
  load_after_push(b, al::kImmediate, 1);
  load_after_push(b, al::kAtTime, 3);
  load_after_push(b, al::kImmediate, kArmLatency + kDecideLatency);
  load_after_push(b, al::kAtTime, kArmLatency + kDecideLatency);

  // Load on the idle transmitter, then send on the new count
  std::printf("  TIME_LOAD on the idle transmitter, then a frame on the loaded time\n");
  b.load_time(0xABCDE00000, true);
  al::Desc d = base_desc();
  d.psdu_len = 0;
  push_exact(b, d, distance_for(d, 9, 1, 4));
  settle(b);
}

// W1C meets a set

using IrqTrace = std::vector<std::pair<uint64_t, bool>>;

// Sample o_irq once a cycle up to a given cycle
void sample_irq(Bench& b, IrqTrace& trace, uint64_t until) {
  while (b.cycle() < until) {
    b.idle(1);
    trace.push_back({b.cycle(), b.irq_out()});
  }
}

// A LATE record on an idle transmitter is written in the cycle after the decision and sets DONE and LATE there.
// The W1C of both lands offset cycles from it. o_irq is sampled in every cycle but the write's two, and its lag
// behind IRQ_STATUS is found from the first run, whose W1C comes a cycle after the set.
void irq_meet(Bench& b, const al::Desc& late, int offset, int& irq_lag) {
  uint32_t status = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (status != 3) {
    int prime = b.push_staged(late);
    if (prime >= 0) b.frame(prime).expect = Expect::kLate;
    b.idle(12);
    status = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
    if (status != 3) b.fail("IRQ_STATUS 0x%x after a LATE record, expected 3", status);
  }

  int id = b.push_staged(late);
  if (id < 0) return;
  b.frame(id).expect = Expect::kLate;
  uint64_t push_cycle = b.frame(id).push_cycle;
  check_late(b, late, push_cycle);
  W1cBit bit;
  bit.set = push_cycle + kArmLatency + kDecideLatency + 1;
  bit.clear = bit.set + static_cast<uint64_t>(offset);
  IrqTrace trace = {{b.cycle(), b.irq_out()}};
  sample_irq(b, trace, bit.clear - 1);
  b.expect_write(reg::kIrqStatus, 3, false, "IRQ_STATUS clear");
  if (b.last_beat().data_cycle != bit.clear)
    b.fail("W1C data phase in cycle %llu, planned %llu", static_cast<unsigned long long>(b.last_beat().data_cycle),
           static_cast<unsigned long long>(bit.clear));
  trace.push_back({b.cycle(), b.irq_out()});
  sample_irq(b, trace, bit.clear + 12);

  // Take the lag from the first fall after a lone clear
  if (irq_lag < 0 && offset > 0) {
    for (const auto& [cycle, level] : trace) {
      if (cycle > bit.clear && !level) {
        irq_lag = static_cast<int>(cycle - bit.clear - 1);
        break;
      }
    }
    if (irq_lag < 0 || irq_lag > 1) {
      b.fail("o_irq falls %d cycles after the W1C takes effect, expected 0 or 1", irq_lag);
      irq_lag = 0;
    }
  }

  // Check o_irq in every sampled cycle
  if (irq_lag < 0) {
    b.fail("o_irq lag not found before the W1C %+d", offset);
    return;
  }
  int low = 0;
  for (const auto& [cycle, level] : trace) {
    bool want = bit.at(cycle - static_cast<uint64_t>(irq_lag));
    low += level ? 0 : 1;
    if (level != want) {
      b.fail("o_irq %d in cycle %llu, expected %d (LATE record in cycle %llu, W1C in %llu)", level,
             static_cast<unsigned long long>(cycle), want, static_cast<unsigned long long>(bit.set),
             static_cast<unsigned long long>(bit.clear));
      break;
    }
  }
  status = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  uint32_t want_status = bit.at(b.last_beat().data_cycle) ? 3u : 0u;
  if (status != want_status) b.fail("IRQ_STATUS 0x%x after the W1C %+d, expected 0x%x", status, offset, want_status);
  std::printf("  W1C of DONE and LATE %+d cycle%s from the LATE record: IRQ_STATUS 0x%x, o_irq low in %d sampled cycle%s\n",
              offset, offset == 1 || offset == -1 ? "" : "s", status, low, low == 1 ? "" : "s");
}

// The tenth record finds the FIFO full and sets RECORD_OVF again in the cycle after its decision, against a
// W1C of RECORD_OVF offset cycles from it. ERROR is read in every cycle around the write.
void ovf_meet(Bench& b, const al::Desc& late, int offset, int& error_lag) {
  uint32_t error = b.expect_read(reg::kError, false, "ERROR");
  if (error != reg::kErrRecordOvf) {
    int prime = b.push_staged(late);
    if (prime >= 0) b.frame(prime).expect = Expect::kDropped;
    b.idle(12);
    error = b.expect_read(reg::kError, false, "ERROR");
    if (error != reg::kErrRecordOvf) b.fail("ERROR 0x%03x after a record met a full FIFO, expected RECORD_OVF alone", error);
  }

  int id = b.push_staged(late);
  if (id < 0) return;
  b.frame(id).expect = Expect::kDropped;
  uint64_t push_cycle = b.frame(id).push_cycle;
  check_late(b, late, push_cycle);
  W1cBit bit;
  bit.set = push_cycle + kArmLatency + kDecideLatency + 1;
  bit.clear = bit.set + static_cast<uint64_t>(offset);
  if (b.cycle() != push_cycle + 1) b.fail("push returned late");

  // Reads, the W1C and reads again, one beat a cycle
  std::vector<Beat> beats;
  add_reads(beats, reg::kError, static_cast<size_t>(bit.clear - push_cycle - 2));
  size_t write_index = beats.size();
  beats.push_back(write_beat(reg::kError, reg::kErrRecordOvf));
  add_reads(beats, reg::kError, 6);
  b.transfer(beats);
  if (beats[write_index].error || beats[write_index].data_cycle != bit.clear)
    b.fail("ERROR W1C in cycle %llu%s, planned %llu", static_cast<unsigned long long>(beats[write_index].data_cycle),
           beats[write_index].error ? " with ERROR" : "", static_cast<unsigned long long>(bit.clear));
  std::vector<Poll> polls = polls_of(b, beats, reg::kError);
  auto expected = [&](uint64_t c) { return bit.at(c) ? reg::kErrRecordOvf : 0u; };
  if (error_lag < 0 && offset > 0) error_lag = calibrate_lag(b, polls, reg::kErrAll, expected, "ERROR after a lone W1C");
  check_polls(b, polls, error_lag, reg::kErrAll, expected, "ERROR around the W1C");
  error = b.expect_read(reg::kError, false, "ERROR");
  uint32_t want = expected(b.last_beat().data_cycle);
  if (error != want) b.fail("ERROR 0x%03x after the W1C %+d, expected 0x%03x", error, offset, want);
  std::printf("  W1C of RECORD_OVF %+d cycle%s from the overflow: ERROR 0x%03x\n", offset,
              offset == 1 || offset == -1 ? "" : "s", error);
}

void test_w1c_meets_set(Bench& b) {
  al::Desc late = late_desc(b);
  b.stage(late);
  b.expect_write(reg::kIrqEnable, 3, false, "IRQ_ENABLE");
  int irq_lag = -1;
  for (int offset : {1, -1, 0}) irq_meet(b, late, offset, irq_lag);
  if (irq_lag >= 0) std::printf("  o_irq follows IRQ_STATUS by %d cycle%s\n", irq_lag, irq_lag == 1 ? "" : "s");
  settle(b);

  // Fill the record FIFO and overflow it once
  std::printf("  eight records held, then overflows against W1C of ERROR\n");
  b.expect_write(reg::kIrqEnable, 0, false, "IRQ_ENABLE");
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  for (int k = 0; k < 8; k++) {
    int id = b.push_staged(late);
    if (id >= 0) b.frame(id).expect = Expect::kLate;
    b.idle(10);
  }
  int error_lag = -1;
  for (int offset : {1, -1, 0}) ovf_meet(b, late, offset, error_lag);
  uint32_t irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 7) b.fail("IRQ_STATUS 0x%x after the overflows, expected 7", irq);
  if (b.irq_out()) b.fail("o_irq high with IRQ_ENABLE 0");
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  settle(b);
}

// REC_POP meets a record write

struct OwnRecord {
  int status;
  int buffer;
  int seq;
  uint64_t ts;
};

bool read_head(Bench& b, Record& r) {
  uint32_t st = b.expect_read(reg::kRecStatus, false, "REC_STATUS");
  if (!(st & 1)) return false;
  r.status = static_cast<int>((st >> 1) & 7);
  r.buffer = static_cast<int>((st >> 4) & 1);
  r.seq = static_cast<int>((st >> 8) & 0xFF);
  uint32_t lo = b.expect_read(reg::kRecTsLo, false, "REC_TS_LO");
  uint32_t hi = b.expect_read(reg::kRecTsHi, false, "REC_TS_HI");
  r.ts = (static_cast<uint64_t>(hi & 0xFF) << 32) | lo;
  return true;
}

void expect_record(Bench& b, const Record& seen, const OwnRecord& want, const char* what) {
  if (seen.status != want.status || seen.buffer != want.buffer || seen.seq != want.seq || seen.ts != want.ts)
    b.fail("%s: record status %d buffer %d seq %d ts 0x%010llx, expected %d, %d, %d, 0x%010llx", what, seen.status,
           seen.buffer, seen.seq, static_cast<unsigned long long>(seen.ts), want.status, want.buffer, want.seq,
           static_cast<unsigned long long>(want.ts));
}

// Read and pop every record, each against the model FIFO in order
void drain_checked(Bench& b, std::deque<OwnRecord>& fifo, const char* what) {
  for (int guard = 0; guard < 12; guard++) {
    Record r;
    if (!read_head(b, r)) break;
    if (fifo.empty()) {
      b.fail("%s: extra record, status %d seq %d", what, r.status, r.seq);
    } else {
      expect_record(b, r, fifo.front(), what);
      fifo.pop_front();
    }
    b.expect_write(reg::kRecPop, 1, false, "REC_POP");
  }
  if (!fifo.empty()) b.fail("%s: %zu records missing", what, fifo.size());
  fifo.clear();
}

// Push the staged late frame on a buffer; the case reads its record itself, so the scoreboard expects none
OwnRecord push_own_late(Bench& b, al::Desc d, int buffer, int& seq, uint64_t* push_cycle) {
  d.buffer = buffer;
  b.expect_write(reg::kDFrame, frame_reg(d), false, "D_FRAME");
  int id = b.push_staged(d);
  OwnRecord r{al::kLate, buffer, seq, al::t_r_at_time(d)};
  seq = (seq + 1) & 0xFF;
  if (id < 0) return r;
  b.frame(id).expect = Expect::kDropped;
  check_late(b, d, b.frame(id).push_cycle);
  if (push_cycle) *push_cycle = b.frame(id).push_cycle;
  return r;
}

uint32_t record_count(uint32_t status) { return (status >> 4) & 15; }

// Read lag of STATUS from a lone REC_POP
int status_lag(Bench& b, const al::Desc& late, int& seq) {
  std::deque<OwnRecord> fifo;
  fifo.push_back(push_own_late(b, late, 0, seq, nullptr));
  b.idle(12);
  Record r;
  if (!read_head(b, r)) b.fail("no record for the calibration frame");
  else expect_record(b, r, fifo.front(), "calibration record");
  std::vector<Beat> beats = {write_beat(reg::kRecPop, 1)};
  add_reads(beats, reg::kStatus, 4);
  b.transfer(beats);
  uint64_t pop = beats[0].data_cycle;
  return calibrate_lag(b, polls_of(b, beats, reg::kStatus), 0xF0, [&](uint64_t c) { return c <= pop ? 0x10u : 0u; },
                       "STATUS after a lone REC_POP");
}

// FIFO of `fill` records, a late frame whose record is written in the cycle after its decision, and a REC_POP
// offset cycles from that write. STATUS is read in every other cycle and must follow the model FIFO, in which
// a pop and a write in one cycle both take effect, a pop of an empty FIFO is ignored, and a write finds the FIFO
// full only when no pop frees an entry in that cycle.
void pop_meet(Bench& b, const al::Desc& late, int fill, int offset, int& seq, int lag) {
  std::deque<OwnRecord> fifo;
  for (int k = 0; k < fill; k++) {
    fifo.push_back(push_own_late(b, late, k & 1, seq, nullptr));
    b.idle(10);
  }
  uint32_t count = record_count(b.status());
  if (count != static_cast<uint32_t>(fill)) b.fail("record count %u before the pop, expected %d", count, fill);
  if (fill > 0) {
    Record r;
    if (read_head(b, r)) expect_record(b, r, fifo.front(), "head before the pop");
  }

  uint64_t push_cycle = 0;
  OwnRecord incoming = push_own_late(b, late, 1, seq, &push_cycle);
  uint64_t write_cycle = push_cycle + kArmLatency + kDecideLatency + 1;
  uint64_t pop_cycle = write_cycle + static_cast<uint64_t>(offset);
  if (b.cycle() != push_cycle + 1) b.fail("push returned late");
  std::vector<Beat> beats;
  add_reads(beats, reg::kStatus, static_cast<size_t>(pop_cycle - push_cycle - 2));
  size_t pop_index = beats.size();
  beats.push_back(write_beat(reg::kRecPop, 1));
  add_reads(beats, reg::kStatus, 8);
  b.transfer(beats);
  if (beats[pop_index].error || beats[pop_index].data_cycle != pop_cycle)
    b.fail("REC_POP in cycle %llu%s, planned %llu", static_cast<unsigned long long>(beats[pop_index].data_cycle),
           beats[pop_index].error ? " with ERROR" : "", static_cast<unsigned long long>(pop_cycle));

  // Step the model FIFO through the cycles of the polls
  std::vector<uint32_t> visible;
  bool dropped = false;
  uint64_t first = push_cycle;
  int held = fill;
  for (uint64_t t = first; t <= beats.back().data_cycle; t++) {
    visible.push_back(static_cast<uint32_t>(held));
    bool popped = t == pop_cycle && held > 0;
    bool written = t == write_cycle && held - (popped ? 1 : 0) < 8;
    if (t == write_cycle && !written) dropped = true;
    if (popped) fifo.pop_front();
    if (written) fifo.push_back(incoming);
    held += (written ? 1 : 0) - (popped ? 1 : 0);
  }
  auto expected = [&](uint64_t c) {
    if (c < first) return static_cast<uint32_t>(fill) << 4;
    return visible[static_cast<size_t>(std::min<uint64_t>(c - first, visible.size() - 1))] << 4;
  };
  check_polls(b, polls_of(b, beats, reg::kStatus), lag, 0xF0, expected, "record count around the pop");
  expect_errors(b, dropped ? reg::kErrRecordOvf : 0u, "REC_POP against a record write");
  std::printf("  %d record%s, REC_POP %+d cycle%s from the write: %d left%s\n", fill, fill == 1 ? "" : "s", offset,
              offset == 1 || offset == -1 ? "" : "s", held, dropped ? ", new record dropped" : "");
  drain_checked(b, fifo, "records after the pop");
  uint32_t st = b.status();
  if (st & (reg::kStatusBuf0 | reg::kStatusBuf1)) b.fail("buffer owned after every record (STATUS 0x%08x)", st);
}

void test_rec_pop_meets_record(Bench& b) {
  al::Desc late = late_desc(b);
  b.stage(late);
  int seq = b.seq_next();
  int lag = status_lag(b, late, seq);
  for (int fill : {3, 0, 8}) {
    for (int offset : {-1, 0, 1}) pop_meet(b, late, fill, offset, seq, lag);
  }
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
  settle(b);
}

// PN stop rule

struct PnSetting {
  uint16_t seed;
  int shape;
  int gain;
};

std::vector<std::pair<int64_t, int8_t>> pn_stream(const PnSetting& pn, size_t chips, uint64_t c_s) {
  std::vector<int8_t> samples = al::shape_frame(al::pn_chips(pn.seed, chips), 0, pn.shape, pn.gain);
  std::vector<std::pair<int64_t, int8_t>> out;
  for (size_t k = 0; k < samples.size(); k++)
    if (samples[k] != 0) out.push_back({static_cast<int64_t>(c_s * 5 + k), samples[k]});
  return out;
}

struct PnResult {
  int words = 0;
  uint64_t last_word = 0;  // cycles after the entering write
  uint64_t bound = 0;
  uint64_t low_from = 0;
};

// Enter PN, leave it offset cycles later, and check the stream, the enables and TEST_CTRL against the rule
PnResult pn_stop(Bench& b, const PnSetting& pn, uint64_t offset, int& lag) {
  PnResult result;
  uint32_t value = pn.seed | (static_cast<uint32_t>(pn.shape) << 16) | (static_cast<uint32_t>(pn.gain) << 24);
  b.expect_write(reg::kTestPn, value, false, "TEST_PN");

  // Enter and leave, reading TEST_CTRL in every cycle between and after
  const size_t tail = 72;
  std::vector<Beat> enter = {write_beat(reg::kTestCtrl, al::kTestPn)};
  std::vector<Beat> leave;
  uint64_t c_w = 0;
  uint64_t c_l = 0;
  if (offset <= 128) {
    add_reads(enter, reg::kTestCtrl, static_cast<size_t>(offset - 1));
    enter.push_back(write_beat(reg::kTestCtrl, 0));
    add_reads(enter, reg::kTestCtrl, tail);
    b.transfer(enter);
    c_w = enter[0].data_cycle;
    c_l = enter[static_cast<size_t>(offset)].data_cycle;
    if (enter[static_cast<size_t>(offset)].error) b.fail("leaving write got ERROR");
  } else {
    add_reads(enter, reg::kTestCtrl, 8);
    b.transfer(enter);
    c_w = enter[0].data_cycle;
    b.idle(c_w + offset - 1 - b.cycle());
    leave = {write_beat(reg::kTestCtrl, 0)};
    add_reads(leave, reg::kTestCtrl, tail);
    b.transfer(leave);
    c_l = leave[0].data_cycle;
    if (leave[0].error) b.fail("leaving write got ERROR");
  }
  if (enter[0].error) b.fail("PN entry got ERROR");
  if (c_l != c_w + offset)
    b.fail("leaving write in cycle %llu, planned %llu", static_cast<unsigned long long>(c_l),
           static_cast<unsigned long long>(c_w + offset));
  b.idle(8);

  // Bound the word count by the chips already on the bus at the leaving write and by PN_STOP_BOUND
  uint64_t c_s = c_w + kPnStartDelay;
  auto tap0 = [&](uint64_t i) { return (c_s * 5 + 4 * i) / 5; };
  uint64_t bound = std::max(c_s, c_l + kPnStopBound);
  int k_hi = 1;
  while (tap0(4 * static_cast<uint64_t>(k_hi)) <= bound) k_hi++;
  uint64_t emitted = 0;
  while (c_s <= c_l && tap0(emitted) <= c_l) emitted++;
  int k_lo = std::max(1, static_cast<int>((emitted + 3) / 4));

  // Take the word count that the lane bus shows
  std::vector<std::pair<int64_t, int8_t>> shown(b.seen().begin(), b.seen().end());
  for (int k = k_lo; k <= k_hi && result.words == 0; k++)
    if (pn_stream(pn, 4 * static_cast<size_t>(k), c_s) == shown) result.words = k;
  if (result.words == 0) {
    std::vector<std::pair<int64_t, int8_t>> want = pn_stream(pn, 4 * static_cast<size_t>(k_hi), c_s);
    size_t k = 0;
    while (k < want.size() && k < shown.size() && want[k] == shown[k]) k++;
    int64_t slot = k < shown.size() ? shown[k].first : (k < want.size() ? want[k].first : -1);
    b.fail("leave at +%llu: no stream of K whole words, K from %d to %d, matches the lane bus (%zu samples seen, "
           "first difference at cycle %lld lane %lld)",
           static_cast<unsigned long long>(offset), k_lo, k_hi, shown.size(), static_cast<long long>(slot / 5),
           static_cast<long long>(slot % 5));
    result.words = k_hi;
  }
  uint64_t last_chip = 4 * static_cast<uint64_t>(result.words) - 1;
  uint64_t c31 = (c_s * 5 + 4 * last_chip + 31) / 5;
  result.last_word = tap0(last_chip - 3) - c_w;
  result.bound = bound - c_w;
  result.low_from = c31 + 1 - c_w;

  // The stream starts on lane 0 of c_s with phase 0
  std::vector<std::pair<int64_t, int8_t>> want = pn_stream(pn, 4 * static_cast<size_t>(result.words), c_s);
  if (!shown.empty() && !want.empty() && shown.front().first != want.front().first)
    b.fail("leave at +%llu: first PN sample at cycle %lld lane %lld, expected cycle %lld lane %lld",
           static_cast<unsigned long long>(offset), static_cast<long long>(shown.front().first / 5),
           static_cast<long long>(shown.front().first % 5), static_cast<long long>(want.front().first / 5),
           static_cast<long long>(want.front().first % 5));
  b.expect_samples(want);
  for (int e = 0; e < 3; e++) b.expect_window(e, static_cast<int64_t>(c_w + kCwLatency), static_cast<int64_t>(c31));

  // MODE reads PN from entry to the leaving write, and ACTIVE falls with the enables
  std::vector<Poll> polls = polls_of(b, enter, reg::kTestCtrl);
  for (const Poll& poll : polls_of(b, leave, reg::kTestCtrl)) polls.push_back(poll);
  auto expected = [&](uint64_t c) {
    uint32_t mode = c > c_w && c <= c_l ? static_cast<uint32_t>(al::kTestPn) : 0u;
    return mode | (c > c_w && c <= c31 ? reg::kTestActive : 0u);
  };
  if (lag < 0) lag = calibrate_lag(b, polls, 0x13, expected, "TEST_CTRL in PN");
  check_polls(b, polls, lag, 0x13, expected, "TEST_CTRL in PN");

  b.wait_quiet(100000);
  b.check_batch();
  return result;
}

void pn_sweep(Bench& b, const std::vector<uint64_t>& offsets) {
  const PnSetting settings[] = {{0x1ACE, 0, 63}, {0x7FFF, 1, 21}, {0x0001, 0, 40}, {0x4D2B, 1, 63}, {0x2222, 0, 21},
                                {0x5555, 1, 40}, {0x6B3D, 0, 63}};
  b.set_quiet_fail(true);
  int lag = -1;
  int checked = 0;
  int before = b.failures();
  int fewest = 1 << 30;
  int most = 0;
  for (size_t k = 0; k < offsets.size(); k++) {
    const PnSetting& pn = settings[k % (sizeof settings / sizeof settings[0])];
    int failures = b.failures();
    PnResult r = pn_stop(b, pn, offsets[k], lag);
    checked++;
    fewest = std::min(fewest, r.words);
    most = std::max(most, r.words);
    std::printf("  leave at +%llu (seed 0x%04x shape %d gain %d): %d word%s, last word from +%llu (bound +%llu), "
                "enables low from +%llu%s\n",
                static_cast<unsigned long long>(offsets[k]), pn.seed, pn.shape, pn.gain, r.words, r.words == 1 ? "" : "s",
                static_cast<unsigned long long>(r.last_word), static_cast<unsigned long long>(r.bound),
                static_cast<unsigned long long>(r.low_from), b.failures() > failures ? ": FAILED" : "");
    std::fflush(stdout);
  }
  std::printf("  checked %d leave offsets, %d to %d words, %d failures\n", checked, fewest, most, b.failures() - before);
}

void test_pn_stop_sweep_early(Bench& b) {
  std::vector<uint64_t> offsets;
  for (uint64_t offset = 1; offset <= 64; offset++) offsets.push_back(offset);
  pn_sweep(b, offsets);
}

void test_pn_stop_sweep_steady(Bench& b) {
  std::vector<uint64_t> offsets;
  for (uint64_t offset = 400; offset < 420; offset++) offsets.push_back(offset);
  for (uint64_t offset : {1001, 2002, 3003}) offsets.push_back(offset);
  pn_sweep(b, offsets);
}

// Reset with every queue and FIFO in use

void test_reset_full(Bench& b) {
  fill_buffer(b, 0, 104);
  fill_buffer(b, 1, 105);
  b.expect_write(reg::kIrqEnable, 7, false, "IRQ_ENABLE");

  // Leave three LATE records in the FIFO for the reset to clear
  al::Desc late = late_desc(b);
  b.stage(late);
  for (int k = 0; k < 3; k++) {
    int id = b.push_staged(late);
    if (id >= 0) b.frame(id).expect = Expect::kDropped;
    b.idle(12);
  }

  // Turn the slot timer on, put a frame on the air and fill the queue behind it
  al::SlotConfig slot;
  slot.period = 200000;
  b.slot_enable(slot, 10000 * 80, true);
  al::Desc a = base_desc();
  a.psdu_len = 20;
  int on_air = push_exact(b, a, distance_for(a, 300, 2, 7));
  if (on_air < 0) return;
  uint64_t c0 = chip_cycle(b.frame(on_air), 300, 2, 0);
  for (int k = 0; k < 4; k++) {
    al::Desc q = base_desc();
    q.buffer = k & 1;
    set_first(q, b.time_at(c0 + 100000 + 30000 * static_cast<uint64_t>(k)));
    b.push(q);
  }
  std::printf("  push to the full queue\n");
  b.push(base_desc(), true);
  uint32_t irq = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (irq != 7) b.fail("IRQ_STATUS 0x%x before the reset, expected 7", irq);
  if (!b.irq_out()) b.fail("o_irq low before the reset");
  uint32_t st = b.status();
  uint32_t want = reg::kStatusBusy | (4u << 1) | (3u << 4) | reg::kStatusBuf0 | reg::kStatusBuf1 | reg::kStatusSlotOn;
  if ((st & ~0x700u) != want) b.fail("STATUS 0x%08x before the reset, expected 0x%08x with the enable bits", st, want);

  // Reset in mid-frame, a REC_POP held over it and reads from the first cycle after it
  b.idle(c0 + 1500 - b.cycle());
  std::printf("  reset 1500 cycles into the frame, REC_POP in the last reset cycle\n");
  const uint32_t reads[] = {reg::kIrqStatus, reg::kError, reg::kStatus, reg::kQueueStatus, reg::kRecStatus,
                            reg::kSlotNextLo, reg::kSeqNext, reg::kTestCtrl};
  std::vector<Beat> beats = {write_beat(reg::kRecPop, 1)};
  for (uint32_t addr : reads) beats.push_back(read_beat(addr));
  b.reset_with_transfers(5, beats);
  expect_first_after_reset(b, beats, "REC_POP held over the reset");
  if (beats[0].error) b.fail("REC_POP held over the reset got ERROR");
  for (size_t k = 1; k < beats.size(); k++)
    if (beats[k].error || beats[k].rdata != 0)
      b.fail("register 0x%03x reads 0x%08x%s after the reset, expected 0", beats[k].addr, beats[k].rdata,
             beats[k].error ? " with ERROR" : "");
  if (b.irq_out()) b.fail("o_irq high after the reset");
  b.check_batch();
  b.check_slot_next("after the reset");
  if (b.expect_read(reg::kError, false, "ERROR") != 0) b.fail("REC_POP on the empty FIFO set an ERROR bit");

  // Fill the queue again behind a frame on the air
  std::printf("  queue filled again after the reset\n");
  al::Desc n = base_desc();
  n.psdu_len = 0;
  push_exact(b, n, distance_for(n, 50, 4, 15));
  for (int k = 0; k < 4; k++) {
    al::Desc q = late_desc(b);
    q.buffer = (k + 1) & 1;
    int id = b.push(q);
    if (id >= 0) b.frame(id).expect = Expect::kLate;
  }
  b.push(late_desc(b), true);
  expect_errors(b, reg::kErrPushFull, "push to the refilled queue");
  settle(b);
  b.expect_write(reg::kIrqStatus, 7, false, "IRQ_STATUS clear");
}

}  // namespace

std::vector<Test> meet_tests(const std::string& build) {
  (void)build;
  return {
      {"push_meets_arm", test_push_meets_arm, ""},
      {"time_load_meets_push", test_time_load_meets_push, ""},
      {"w1c_meets_set", test_w1c_meets_set, ""},
      {"rec_pop_meets_record", test_rec_pop_meets_record, ""},
      {"pn_stop_sweep_early", test_pn_stop_sweep_early, ""},
      {"pn_stop_sweep_steady", test_pn_stop_sweep_steady, ""},
      {"reset_full", test_reset_full, "design review row 5"},
  };
}
