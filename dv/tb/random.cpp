// Random frame schedules

#include <algorithm>
#include <cstdio>
#include <set>

#include "bench.h"
#include "tests.h"

namespace {

constexpr uint64_t kMask = al::kTimeMask;

class Draw {
 public:
  explicit Draw(std::mt19937_64& rng) : rng_(rng) {}
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  uint64_t range64(uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

 private:
  std::mt19937_64& rng_;
};

uint64_t chip_count(const al::Desc& d) {
  auto s = al::section_chips(d);
  return s[0] + s[1] + s[2] + s[3] + al::sts_chip_count(d);
}

uint16_t draw_count(Draw& r) {
  int pick = r.range(0, 99);
  if (pick < 90) return static_cast<uint16_t>(r.range(0, 64));
  if (pick < 98) return static_cast<uint16_t>(r.range(65, 1000));
  return static_cast<uint16_t>(r.chance(0.3) ? 4095 : r.range(1001, 4095));
}

// A descriptor with short preambles and payloads weighted up
al::Desc draw_desc(Draw& r) {
  al::Desc d;
  d.timing = al::kAtTime;
  int pick = r.range(0, 99);
  d.sym_len = pick < 86 ? al::kSym32 : pick < 94 ? al::kSym128 : al::kSym512;
  d.burst_mode = r.range(0, 1);
  pick = r.range(0, 999);
  d.preamble_len = pick < 800 ? 16 : pick < 950 ? r.range(17, 32) : pick < 995 ? r.range(33, 128) : r.range(129, 1024);
  d.code_index = r.range(0, 17);
  d.sfd = static_cast<uint8_t>(r.range(1, 255));
  d.auto_hdr = r.chance(0.5);

  // Long symbols get short payloads, to keep the run time down
  int min_len = d.auto_hdr ? 5 : 2;
  pick = r.range(0, 99);
  if (d.sym_len == al::kSym512) d.psdu_len = pick < 70 ? 0 : r.range(min_len, 6);
  else if (d.sym_len == al::kSym128) d.psdu_len = pick < 50 ? 0 : r.range(min_len, 9);
  else if (pick < 35) d.psdu_len = 0;
  else if (pick < 85) d.psdu_len = r.range(min_len, 12);
  else if (pick < 99) d.psdu_len = r.range(min_len, 60);
  else d.psdu_len = r.range(min_len, 1023);
  d.buffer = r.range(0, 1);
  d.tag_id = static_cast<uint16_t>(r.range(0, 65535));
  d.shape = r.range(0, 1);
  d.gain = r.chance(0.1) ? 63 : r.chance(0.05) ? 0 : r.range(1, 63);
  d.antd = static_cast<uint16_t>(r.chance(0.2) ? 0 : r.range(0, 65535));
  d.scr_seed = static_cast<uint16_t>(r.range(1, 32767));

  // An STS is long (4 segments are 134,000 chips), so it is rare and comes with a short preamble and payload
  for (auto& word : d.sts_key) word = static_cast<uint32_t>(r.range64(0, 0xFFFFFFFF));
  for (auto& word : d.sts_iv) word = static_cast<uint32_t>(r.range64(0, 0xFFFFFFFF));
  if (r.chance(0.03)) {
    d.sts_mode = r.range(al::kStsBeforePhr, al::kStsAfterPayload);
    pick = r.range(0, 99);
    d.sts_segments = pick < 70 ? 0 : pick < 95 ? 1 : 2;
    d.preamble_len = r.chance(0.8) ? 16 : r.range(17, 24);
    d.sym_len = r.chance(0.8) ? al::kSym32 : al::kSym128;
    d.psdu_len = std::min(d.psdu_len, 12);
  } else if (r.chance(0.02)) {
    d.sts_segments = r.range(1, 2);
  }
  for (int e = 0; e < 3; e++) {
    d.lead[static_cast<size_t>(e)] = draw_count(r);
    d.lag[static_cast<size_t>(e)] = draw_count(r);
  }
  return d;
}

int max_lead(const al::Desc& d) { return std::max({d.lead[0], d.lead[1], d.lead[2]}); }

constexpr uint32_t kPeriod100us = 3194880;

// Slot timer with a random period, correction within 200 ppm and jitter, S_0 a little ahead
void enable_slots(Bench& b, Draw& r) {
  al::SlotConfig c;
  c.period = r.chance(0.8) ? kPeriod100us - 160000 + static_cast<uint32_t>(r.range(0, 320000))
                           : static_cast<uint32_t>(r.range(static_cast<int>(kSlotPeriodMin), 400000));
  c.corr = r.range(-858993, 858993);
  c.jitter = r.chance(0.5);
  c.jitter_width = c.jitter ? r.range(0, 16) : 0;
  c.jitter_seed = static_cast<uint16_t>(c.jitter ? r.range(1, 65535) : r.range(0, 65535));
  b.slot_enable(c, r.range(kSlotEnableLead * 80, 2000 * 80), true);
}

// Offset that puts candidate k's first chip distance units after the decision time
uint64_t slot_offset_for(const SlotRun& run, uint64_t k, const al::Desc& d, uint64_t t_dec, int64_t distance) {
  uint64_t slot = al::slot_start(run.config, k) + al::slot_jitter(run.config, k);
  return (t_dec + static_cast<uint64_t>(distance) + al::frame_span_units(d) - slot - d.antd) & kMask;
}

// T_r of a slot frame decided with every enable low, and whether it is late
uint64_t slot_outcome(const SlotRun& run, uint64_t pair, const al::Desc& d, uint64_t t_dec, bool* late) {
  al::AfeState low;
  uint64_t t_r = 0;
  for (uint64_t k = pair; k < pair + 2; k++) {
    t_r = al::t_r_slot(d, al::slot_start(run.config, k), al::slot_jitter(run.config, k));
    al::Desc view = d;
    view.timing = al::kAtTime;
    view.sched_time = (t_r - d.antd) & kMask;
    *late = al::is_late(view, t_dec, low);
    if (!*late) break;
  }
  return t_r;
}

void set_first(al::Desc& d, uint64_t t_first) {
  d.sched_time = (t_first + al::frame_span_units(d) - d.antd) & kMask;
}

}  // namespace

RandomResult random_schedules(Bench& b, int frames) {
  Draw r(b.rng());
  RandomResult result;
  std::set<int> cells;
  int sent = 0;
  int late = 0;
  int immediate = 0;
  int wraps = 0;
  int batches = 0;
  int aborts = 0;
  int aborted = 0;
  int resets = 0;
  int slot_frames = 0;
  int sts_frames = 0;
  int refused_loads = 0;
  auto start_cycle = b.cycle();

  // Random buffer contents
  for (int buffer = 0; buffer < 2; buffer++) {
    std::vector<uint8_t> bytes(1024);
    for (auto& v : bytes) v = static_cast<uint8_t>(r.range(0, 255));
    b.write_buffer(buffer, bytes);
  }

  while (result.frames < frames) {
    // Time loads, some just short of the wrap; the slot timer must be off for them
    if (r.chance(0.1)) {
      uint64_t value = r.chance(0.7) ? (uint64_t{1} << 40) - r.range64(0, 3000000) : r.range64(0, kMask);
      if (b.slot_on()) {
        if (r.chance(0.3)) {
          b.load_time(value, false);
          uint32_t err = b.expect_read(reg::kError, false, "ERROR");
          if (err != reg::kErrTimeLoadBusy) b.fail("ERROR 0x%03x after a time load with the slot timer on", err);
          b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
          refused_loads++;
        }
        b.slot_disable(true);
      }
      b.load_time(value, true);
    }
    if (!b.slot_on()) enable_slots(b, r);
    if (b.failed() && !b.slot_on()) break;
    if (r.chance(0.05)) b.set_seq_next(r.range(0, 255));
    if (r.chance(0.1)) {
      std::vector<uint8_t> bytes(static_cast<size_t>(r.range(1, 256)));
      for (auto& v : bytes) v = static_cast<uint8_t>(r.range(0, 255));
      b.write_buffer(r.range(0, 1), bytes);
    }

    int count = std::min(frames - result.frames, r.range(1, 3));
    b.set_watchdog(30000000);

    // First frame on the idle transmitter, placed exactly against the late rule
    al::Desc d = draw_desc(r);
    int kind = r.range(0, 99);
    bool slot = r.chance(0.07) && b.slot_on();
    if (kind < 15 && !slot) d.timing = al::kImmediate;
    if (slot) d.timing = al::kAtSlot;
    b.stage(d);
    uint64_t c_dec = b.cycle() + 5 + kArmLatency + kDecideLatency;
    uint64_t t_dec = b.time_at(c_dec);
    if (slot) {
      // Offered pair in the arm cycle, which waits for SLOT_READY_LATENCY after the enable
      const SlotRun& run = b.slot_run();
      uint64_t c_arm = std::max(c_dec - kDecideLatency, run.enable_cycle + kSlotReadyLatency);
      c_dec = c_arm + kDecideLatency;
      t_dec = b.time_at(c_dec);
      uint64_t pair = run.offered(c_arm);
      int64_t boundary = static_cast<int64_t>(al::kLeadFixed + max_lead(d)) * 80;
      int pick = r.range(0, 99);
      uint64_t offset;
      if (pick < 65) offset = slot_offset_for(run, pair, d, t_dec, boundary + (r.chance(0.3) ? r.range(0, 79) : r.range(0, 400 * 80)));
      else if (pick < 75) offset = slot_offset_for(run, pair, d, t_dec, boundary - 1 - r.range(0, 30000));
      else if (pick < 85) offset = slot_offset_for(run, pair + 1, d, t_dec, boundary - 1 - r.range(0, 30000));
      else offset = r.range64(0, run.config.period / 4);

      // A slot too far ahead for the drawn distance is taken as it comes, without waiting longer
      if (offset >= 0x80000000u) offset = r.range64(0, 400 * 80);
      d.slot_offset = static_cast<uint32_t>(offset);
      b.write(reg::kDSlotOffset, d.slot_offset);
      b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
    } else if (kind >= 15) {
      int64_t boundary = static_cast<int64_t>(al::kLeadFixed + max_lead(d)) * 80;
      int64_t distance;
      if (kind < 80) distance = boundary + (r.chance(0.3) ? r.range(0, 79) : r.range(0, 400 * 80));
      else if (kind < 92) distance = boundary - 1 - r.range(0, 30000);
      else distance = -static_cast<int64_t>(r.range(1, 2000000));
      set_first(d, (t_dec + static_cast<uint64_t>(distance)) & kMask);
    }
    if (!slot) {
      b.write(reg::kDTimeLo, static_cast<uint32_t>(d.sched_time));
      b.write(reg::kDTimeHi, static_cast<uint32_t>(d.sched_time >> 32));
    }
    int first = b.push_staged(d);
    if (first < 0) break;
    if (!slot && b.frame(first).push_cycle + kArmLatency + kDecideLatency != c_dec) b.fail("push landed off its planned cycle");
    b.frame(first).expect = d.timing == al::kImmediate ? Expect::kSent : Expect::kEither;

    // Upper bound on the time of the last chip so far
    uint64_t t_free = d.timing == al::kImmediate
                          ? t_dec + static_cast<uint64_t>(al::kLeadFixed + max_lead(d) + 2) * 80
                          : al::t_first_from_t_r(d, al::t_r_at_time(d));
    bool first_late = !slot && kind >= 80;
    if (slot) {
      uint64_t pair = b.slot_run().offered(c_dec - kDecideLatency);
      t_free = al::t_first_from_t_r(d, slot_outcome(b.slot_run(), pair, d, t_dec, &first_late));
      slot_frames++;
    }
    t_free = (t_free + chip_count(d) * 64) & kMask;
    if (first_late) t_free = (t_dec + 300 * 80) & kMask;

    // Queued frames, on time with margin or clearly past
    for (int k = 1; k < count; k++) {
      al::Desc q = draw_desc(r);
      uint64_t gap = static_cast<uint64_t>(al::kLeadFixed + max_lead(q) + 60 + r.range(0, 1500)) * 80 + r.range(0, 79);
      int pick = r.range(0, 99);

      // A queued slot frame takes whichever pair is offered when it is armed, so it ends the batch
      if (b.slot_on() && k == count - 1 && r.chance(0.05)) {
        q.timing = al::kAtSlot;
        q.slot_offset = static_cast<uint32_t>(al::frame_span_units(q) +
                                              static_cast<uint64_t>(al::kLeadFixed + max_lead(q) + 60) * 80 +
                                              r.range64(0, b.slot_run().config.period / 8));
        int id = b.push(q);
        if (id < 0) break;
        b.frame(id).expect = Expect::kEither;
        slot_frames++;
        continue;
      }
      if (pick < 20) {
        q.timing = al::kImmediate;
        t_free = (t_free + static_cast<uint64_t>(al::kLeadFixed + max_lead(q) + 2) * 80 + chip_count(q) * 64) & kMask;
      } else if (pick < 27) {
        set_first(q, (b.now_time() - static_cast<uint64_t>(r.range(100000, 5000000))) & kMask);
      } else {
        uint64_t t_first = (t_free + gap) & kMask;
        set_first(q, t_first);
        t_free = (t_first + chip_count(q) * 64) & kMask;
      }
      int id = b.push(q);
      if (id < 0) break;
      b.frame(id).expect = pick >= 20 && pick < 27 ? Expect::kLate : pick < 20 ? Expect::kSent : Expect::kEither;
    }

    // Another slave stalls the bus while the bench waits
    if (r.chance(0.3)) b.set_other_slave_waits(0.3);

    // A point somewhere between the push and the end of the first frame
    auto inside_first = [&]() {
      int span = static_cast<int>(chip_count(d) * 4 / 5) + al::kLeadFixed + max_lead(d) + 420;
      return b.cycle() + static_cast<uint64_t>(r.range(0, span));
    };

    // A lone frame is sometimes cut by a reset
    bool reset_now = count == 1 && r.chance(0.05);
    if (reset_now) {
      b.run_until(inside_first());
      int length = r.range(1, 6);
      std::printf("  reset for %d cycles in cycle %llu\n", length, static_cast<unsigned long long>(b.cycle()));
      b.reset(length);
      resets++;
    }

    // Some batches are cut by an abort
    if (!reset_now && r.chance(0.08)) {
      b.run_until(inside_first());
      for (int i = 0; i < b.frames_in_batch(); i++) b.frame(i).expect = Expect::kAny;
      b.abort();
      aborts++;
    }

    b.wait_quiet(8000000);
    b.set_other_slave_waits(0.0);

    // Coverage of what went out
    for (int i = 0; i < b.frames_in_batch(); i++) {
      const Frame& f = b.frame(i);
      if (!f.have_record) continue;
      if (f.d.timing == al::kImmediate) immediate++;
      if (f.d.sts_mode != al::kStsOff) sts_frames++;
      if (f.record.status == al::kLate) late++;
      if (f.record.status == al::kAborted) aborted++;
      if (f.record.status != al::kSent) continue;
      sent++;
      uint64_t t_first = (f.record.ts - al::frame_span_units(f.d)) & kMask;
      uint64_t lane = (((t_first >> 4) - (f.epoch_time >> 4)) & kSampleMask) % 5;
      cells.insert(static_cast<int>(lane * 16 + (t_first & 15)));
      if (t_first + chip_count(f.d) * 64 > kMask) wraps++;
    }

    int before = b.failures();
    int in_batch = b.frames_in_batch();
    b.check_batch();
    batches++;
    result.frames += in_batch;
    if (b.failures() > before) {
      result.failed_frames += in_batch;
      std::printf("  batch %d failed (%d frames)\n", batches, in_batch);
    }
    if (batches % 20 == 0) {
      std::printf("  %d frames, %d sent, %d late, %d immediate, %d wraps, %zu of 80 lane and phase cells, cycle %llu\n",
                  result.frames, sent, late, immediate, wraps, cells.size(),
                  static_cast<unsigned long long>(b.cycle() - start_cycle));
      std::fflush(stdout);
    }
  }
  std::printf("  %d frames, %d sent, %d late, %d immediate, %d wraps, %zu of 80 lane and phase cells\n", result.frames,
              sent, late, immediate, wraps, cells.size());
  std::printf("  %d batches, %d with an abort, %d frames aborted, %d resets\n", batches, aborts, aborted, resets);
  std::printf("  %d slot frames pushed, %d frames with an STS recorded, %d time loads refused with the slot timer on\n",
              slot_frames, sts_frames, refused_loads);
  std::printf("cells:");
  for (int cell : cells) std::printf(" %d", cell);
  std::printf("\n");
  return result;
}
