// Receiver top-level cases of reset in a window and on the bus

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "rx_cases.h"

namespace rxtb {

namespace {

constexpr int kResetCycles = 4;
constexpr double kSymbolCycles = static_cast<double>(kSym) / kUnitsPerCycle;

uint32_t phy_of(const WindowConfig& c) {
  return static_cast<uint32_t>(c.symlen) | (static_cast<uint32_t>(c.burst) << 4) |
         (static_cast<uint32_t>(c.code) << AL_RX_W_PHY_CODE_SHIFT) |
         (static_cast<uint32_t>(c.sfd) << AL_RX_W_PHY_SFD_SHIFT);
}

// Bench time of tap 0 of a chip of the frame on its single path
double chip_time(const ChannelSource& s, size_t chip) {
  return s.to_bench(static_cast<double>(s.truth().t_first) + al_channel::kChipUnits * static_cast<double>(chip) +
                    s.config().tau);
}

Beacon random_beacon(Bench& b, int chips, int burst, int psdu) {
  Beacon x;
  x.desc = beacon(chips, burst, 128, psdu, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b),
                  static_cast<int>(b.random() % 2));
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_phase = 6.283 * fraction(b);
  x.payload_seed = b.random();
  x.open_to_first = -60 * kSym;
  return x;
}

// A beacon and its at-time window
struct Opened {
  Window w;
  std::shared_ptr<ChannelSource> source;
};

Opened open_beacon(Host& h, const Beacon& x) {
  Bench& b = h.bench();
  Placement p = place(b, x.open_to_first);
  Opened opened;
  opened.source = source_at(b, x.desc, x.payload_seed, p, x.air);
  b.set_source(opened.source);
  b.note("beacon %s, first chip %.1f symbols after T_open", mode_name(x.desc),
         static_cast<double>(x.open_to_first) / kSym);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  opened.w = h.start(c);
  return opened;
}

// Watch with back-to-back STATUS reads so that the next cycle is target and the last sample
// is the phase of target - 1
bool run_to(Host& h, Window& w, uint64_t target, uint64_t limit) {
  Bench& b = h.bench();
  if (b.cycle() + 2 > target) {
    b.fail("bench: the planned reset cycle %" PRIu64 " has passed (cycle %" PRIu64 ")", target, b.cycle());
    return false;
  }
  h.watch(w, limit, [&b, target](const Window&) { return b.cycle() + 1 >= target; });
  if (b.cycle() != target || w.sample_cycle + 1 != target) {
    b.fail("bench: watch stopped in cycle %" PRIu64 " with its last sample in %" PRIu64 ", planned reset in %" PRIu64,
           b.cycle(), w.sample_cycle, target);
    return false;
  }
  return true;
}

bool expect_phase_before(Bench& b, const Window& w, int phase, const char* what) {
  if (w.phase_now == phase) return true;
  b.fail("%s: STATUS reads %s in cycle %" PRIu64 ", the last before the reset, expected %s", what,
         phase_name(w.phase_now), w.sample_cycle, phase_name(phase));
  return false;
}

// Reset from now, then a good beacon in an immediate window. W_PHY is written with its address
// phase in the last reset cycle, so its data phase is held over it. W_SCRAMBLER follows in the
// first cycle after reset, then W_TIMEOUT and the start. A start any earlier is refused with
// CONFIG_INVALID, because SFD and W_SCRAMBLER reset to 0.
Window reset_and_receive(Host& h, const Beacon& x, const char* what) {
  Bench& b = h.bench();

  // Place the beacon for a start whose data phase is the third cycle after reset
  uint64_t reset_end = b.cycle() + kResetCycles;
  uint64_t planned_start = reset_end + 3;
  WindowConfig c = config_for(x.desc);
  c.timeout = static_cast<uint32_t>(90 * kSym);
  c.configure = false;
  Placement p;
  p.t_open = b.time_of(planned_start + kStartLatency);
  p.t_first = p.t_open + x.open_to_first;
  auto source = source_at(b, x.desc, x.payload_seed, p, x.air);
  b.set_source(source);

  // Write the configuration and start back to back
  std::vector<Beat> beats = {
      write_beat(AL_RX_W_PHY_OFFSET, phy_of(c)),
      write_beat(AL_RX_W_SCRAMBLER_OFFSET, c.scrambler),
      write_beat(AL_RX_W_TIMEOUT_OFFSET, c.timeout),
      write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START),
      write_beat(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE),
      read_beat(AL_RX_STATUS_OFFSET),
  };
  uint64_t reset_start = b.cycle();
  b.note("%s: reset in cycles %" PRIu64 " to %" PRIu64 ", then %s", what, reset_start, reset_end - 1,
         mode_name(x.desc));
  b.reset_with_transfers(kResetCycles, beats);
  h.reset_model();

  // Check the bus timing around reset
  if (b.reset_end() != reset_end)
    b.fail("%s: reset ended with cycle %" PRIu64 ", planned %" PRIu64, what, b.reset_end(), reset_end);
  if (beats[0].addr_cycle + 1 != b.reset_end())
    b.fail("%s: W_PHY address phase in cycle %" PRIu64 ", not the last reset cycle", what, beats[0].addr_cycle);
  if (beats[1].addr_cycle != b.reset_end())
    b.fail("%s: W_SCRAMBLER address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64, what,
           beats[1].addr_cycle, b.reset_end());
  for (const Beat& beat : beats) {
    if (beat.error) b.fail("%s: access 0x%03x after reset got ERROR", what, beat.addr);
  }
  const Beat& start = beats[3];
  if (start.data_cycle != planned_start)
    b.fail("%s: start's data phase in cycle %" PRIu64 ", planned %" PRIu64, what, start.data_cycle, planned_start);
  uint32_t pending = static_cast<uint32_t>(kPhasePending) | AL_RX_STATUS_OWNED(0);
  if (beats[5].rdata != pending)
    b.fail("%s: STATUS reads 0x%02x two cycles after the start, expected 0x%02x (PENDING, buffer 0 owned)", what,
           beats[5].rdata, pending);

  // Receive the beacon with every check
  Window w = h.adopt(c, start.data_cycle, 0);
  h.watch(w, end_limit(b, *source));
  Expect e;
  e.beacon = source;
  Record r;
  h.finish(w, e, &r);
  if (r.status != AL_RX_OK) b.fail("%s: beacon after reset not received", what);
  return w;
}

// Cases: reset in a window, then a beacon

// Reset about 10 symbols into a 128-symbol preamble, the window opened about 60 symbols before it
void reset_acquisition(Bench& b) {
  Host h(b);
  h.init();
  Beacon x = random_beacon(b, 128, 1, 20);
  x.open_to_first = 60 * kSym;
  Opened cut = open_beacon(h, x);
  uint64_t target = b.cycle_at(chip_time(*cut.source, 0) + 10.0 * kSym);
  b.note("reset planned in cycle %" PRIu64 ", 10 symbols after the first chip", target);
  if (!run_to(h, cut.w, target, end_limit(b, *cut.source))) return;
  expect_phase_before(b, cut.w, kPhaseSearch, "reset in acquisition");

  Beacon y = random_beacon(b, 128, 0, 20);
  reset_and_receive(h, y, "reset in acquisition");
  h.figures().print("after reset in acquisition");
}

// Reset in the channel estimate, a few symbols after lock
void reset_estimate(Bench& b) {
  Host h(b);
  h.init();
  Beacon x = random_beacon(b, 128, 0, 20);
  Opened cut = open_beacon(h, x);
  h.watch(cut.w, end_limit(b, *cut.source), [](const Window& now) { return now.phase_now == kPhaseSfd; });
  if (!cut.w.saw(kPhaseSfd)) {
    b.fail("the cut window never locked");
    return;
  }

  // Aim past lock and nine symbols of carrier offset into the E symbols of estimate
  uint64_t target = cut.w.first(kPhaseSfd) + static_cast<uint64_t>(14.0 * kSymbolCycles);
  b.note("lock in cycle %" PRIu64 ", reset planned in cycle %" PRIu64 ", 14 symbols later", cut.w.first(kPhaseSfd), target);
  if (!run_to(h, cut.w, target, end_limit(b, *cut.source))) return;
  expect_phase_before(b, cut.w, kPhaseSfd, "reset in the estimate");

  Beacon y = random_beacon(b, 128, 1, 33);
  reset_and_receive(h, y, "reset in the estimate");
  h.figures().print("after reset in the estimate");
}

// Reset halfway through the PHR
void reset_phr(Bench& b) {
  Host h(b);
  h.init();
  Beacon x = random_beacon(b, 512, 1, 30);
  Opened cut = open_beacon(h, x);
  const al_channel::Truth& truth = cut.source->truth();
  size_t middle = (truth.rmarker_chip + truth.payload_first_chip) / 2;
  uint64_t target = b.cycle_at(chip_time(*cut.source, middle));
  b.note("reset planned in cycle %" PRIu64 ", at PHR chip %zu of %zu", target, middle - truth.rmarker_chip,
         truth.payload_first_chip - truth.rmarker_chip);
  if (!run_to(h, cut.w, target, end_limit(b, *cut.source))) return;
  expect_phase_before(b, cut.w, kPhaseData, "reset in the PHR");
  h.forget(cut.w.buffer, static_cast<size_t>(x.desc.psdu_len));

  Beacon y = random_beacon(b, 128, 1, 12);
  reset_and_receive(h, y, "reset in the PHR");
  h.check_buffer(1, "buffer 1 after reset in the PHR");
  h.figures().print("after reset in the PHR");
}

// Reset halfway through the payload, with part of the PSDU written
void reset_payload(Bench& b) {
  Host h(b);
  h.init();
  Beacon x = random_beacon(b, 128, 0, 60);
  Opened cut = open_beacon(h, x);
  const al_channel::Truth& truth = cut.source->truth();
  size_t middle = truth.payload_first_chip + truth.payload_chips / 2;
  uint64_t target = b.cycle_at(chip_time(*cut.source, middle));
  b.note("reset planned in cycle %" PRIu64 ", halfway through the payload", target);
  if (!run_to(h, cut.w, target, end_limit(b, *cut.source))) return;
  expect_phase_before(b, cut.w, kPhaseData, "reset in the payload");
  h.forget(cut.w.buffer, static_cast<size_t>(x.desc.psdu_len));

  Beacon y = random_beacon(b, 128, 0, 12);
  reset_and_receive(h, y, "reset in the payload");
  h.check_buffer(1, "buffer 1 after reset in the payload");
  h.figures().print("after reset in the payload");
}

// A reference beacon finds its SFD some cycles after its start. The same beacon and window are
// sent again from a cycle of the same parity, so that the receiver repeats the window cycle for
// cycle, and reset falls that many cycles after the first DATA cycle.
void reset_after_sfd(Bench& b, const std::vector<int>& offsets) {
  Host h(b);
  h.init();
  Beacon x = random_beacon(b, 128, 1, 20);
  x.air.carrier_ppm = 15.0;
  x.air.clock_ppm = 15.0;
  if (b.cycle() % 2) b.idle(1);
  Opened reference = open_beacon(h, x);
  h.watch(reference.w, end_limit(b, *reference.source));
  Expect e;
  e.beacon = reference.source;
  Record r;
  h.finish(reference.w, e, &r);
  if (r.status != AL_RX_OK || !reference.w.saw(kPhaseData)) {
    b.fail("the reference beacon was not received");
    return;
  }
  uint64_t lock = reference.w.first(kPhaseSfd) - reference.w.c_d;
  uint64_t data = reference.w.first(kPhaseData) - reference.w.c_d;
  b.note("reference: lock %" PRIu64 " and DATA %" PRIu64 " cycles after the start's data phase", lock, data);

  for (int offset : offsets) {
    char what[64];
    std::snprintf(what, sizeof what, "reset %d cycles after the first DATA cycle", offset);
    if (b.cycle() % 2) b.idle(1);
    Opened cut = open_beacon(h, x);
    uint64_t target = cut.w.c_d + data + static_cast<uint64_t>(offset);
    if (!run_to(h, cut.w, target, end_limit(b, *cut.source))) return;

    // Check that the window repeats the reference
    bool repeats = cut.w.saw(kPhaseSfd) && cut.w.first(kPhaseSfd) - cut.w.c_d == lock;
    if (offset == 0) repeats = repeats && cut.w.phase_now == kPhaseSfd;
    if (offset > 0) repeats = repeats && cut.w.saw(kPhaseData) && cut.w.first(kPhaseData) - cut.w.c_d == data;
    if (!repeats) {
      b.fail("%s: premise: the window does not repeat the reference (phase %s in cycle %" PRIu64 ")", what,
             phase_name(cut.w.phase_now), cut.w.sample_cycle);
    }
    h.forget(cut.w.buffer, static_cast<size_t>(x.desc.psdu_len));

    Beacon y = random_beacon(b, 128, 1, 17);
    reset_and_receive(h, y, what);
  }
  h.figures().print("after reset in DATA");
}

// Cases: reset with records held

// A beacon whose record is not popped. The host reads only the head record, so a PSDU behind
// it is checked here.
Window receive_kept(Host& h, const Beacon& x) {
  Bench& b = h.bench();
  bool head = h.fifo_count() == 0;
  Opened opened = open_beacon(h, x);
  h.watch(opened.w, end_limit(b, *opened.source));
  Expect e;
  e.beacon = opened.source;
  e.pop = false;
  Record r;
  h.finish(opened.w, e, &r);
  if (head && r.status != AL_RX_OK) b.fail("beacon into buffer %d not received", opened.w.buffer);
  if (!head) h.expect_psdu(opened.w.buffer, opened.source->truth().psdu, "PSDU behind the head record");
  return opened.w;
}

// OK records hold both buffers. After reset neither is held, the next start takes buffer 0 and the
// one after it buffer 1, and both PSDUs read as received until a window overwrites them.
void reset_held_records(Bench& b) {
  Host h(b);
  h.init();
  Beacon first = random_beacon(b, 128, 1, 24);
  Beacon second = random_beacon(b, 128, 0, 40);
  receive_kept(h, first);
  receive_kept(h, second);
  uint32_t status = b.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS with both buffers held");
  if (status != (AL_RX_STATUS_HELD(0) | AL_RX_STATUS_HELD(1)))
    b.fail("STATUS reads 0x%02x with both records unpopped, expected 0x%02x", status,
           AL_RX_STATUS_HELD(0) | AL_RX_STATUS_HELD(1));
  h.start_refused(config_for(first.desc), AL_RX_ERROR_NO_BUFFER, "both buffers held");

  // Read STATUS across the last reset cycle, then the records
  std::vector<Beat> beats = {read_beat(AL_RX_STATUS_OFFSET), read_beat(AL_RX_STATUS_OFFSET),
                             read_beat(AL_RX_REC_COUNT_OFFSET), read_beat(AL_RX_REC_STATUS_OFFSET),
                             read_beat(AL_RX_IRQ_STATUS_OFFSET)};
  b.note("reset with both buffers held");
  b.reset_with_transfers(kResetCycles, beats);
  h.reset_model();
  if (beats[1].addr_cycle != b.reset_end())
    b.fail("second STATUS read's address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64,
           beats[1].addr_cycle, b.reset_end());
  const char* names[] = {"STATUS held over reset", "STATUS", "REC_COUNT", "REC_STATUS", "IRQ_STATUS"};
  for (size_t k = 0; k < beats.size(); k++) {
    if (beats[k].error || beats[k].rdata != 0)
      b.fail("%s after reset reads 0x%08x%s, expected 0", names[k], beats[k].rdata, beats[k].error ? " (ERROR)" : "");
  }
  h.check_buffer(0, "held PSDU in buffer 0 after reset");
  h.check_buffer(1, "held PSDU in buffer 1 after reset");

  // Fill buffer 0, then buffer 1
  b.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE, false, "IRQ_ENABLE");
  Window third = receive_kept(h, random_beacon(b, 128, 0, 16));
  if (third.buffer != 0) b.fail("bench: model expected buffer %d for the first window after reset", third.buffer);
  h.check_buffer(1, "held PSDU in buffer 1 after the first window");
  Window fourth = receive_kept(h, random_beacon(b, 128, 1, 8));
  if (fourth.buffer != 1) b.fail("bench: model expected buffer %d for the second window after reset", fourth.buffer);
  h.figures().print("after reset with records held");
}

// Cases: reset while a data phase waits

// Reset from the cycle after the address phase of the last beat given, with the data phase
// waiting, then the following beats
struct Held {
  std::vector<Beat> done;
  uint64_t reset_start = 0;
};

Held reset_under(Bench& b, std::vector<Beat> before, std::vector<Beat> after) {
  Held held;
  size_t next = 0;
  size_t total = before.size() + after.size();
  held.done.resize(total);
  b.stream(
      [&](Beat& beat) {
        if (next == before.size()) {
          held.reset_start = b.cycle();
          b.reset(kResetCycles);
        }
        if (next >= total) return false;
        beat = next < before.size() ? before[next] : after[next - before.size()];
        next++;
        return true;
      },
      [&](const Beat& beat, size_t index) { held.done[index] = beat; });
  return held;
}

void expect_quiet_start(Bench& b, const Held& held, const char* what) {
  if (b.reset_start() != held.reset_start)
    b.fail("%s: bench: reset began in cycle %" PRIu64 ", planned %" PRIu64, what, b.reset_start(), held.reset_start);
  if (b.reset_start_ready() || b.reset_start_resp() || b.reset_start_rdata() != 0)
    b.fail("%s: first reset cycle %" PRIu64 " has o_hreadyout %d, o_hresp %d, o_hrdata 0x%08x, expected all low", what,
           b.reset_start(), b.reset_start_ready(), b.reset_start_resp(), b.reset_start_rdata());
}

// A byte and a halfword write to an RX buffer, each with its read-modify-write wait state in the
// first reset cycle. Each must be held until reset ends and then performed whole.
void reset_subword_write(Bench& b) {
  Host h(b);
  h.init();
  struct Step {
    int buffer;
    uint32_t word;
    uint32_t lane;
    uint8_t size;
  };
  const Step steps[] = {{1, 5, 2, 0}, {0, 77, 2, 1}, {1, 200, 0, 1}, {0, 3, 3, 0}};
  for (const Step& step : steps) {
    char what[64];
    std::snprintf(what, sizeof what, "%s write to buffer %d word %u lane %u", step.size ? "halfword" : "byte",
                  step.buffer, step.word, step.lane);
    uint32_t addr = AL_RX_BUF_OFFSET(static_cast<uint32_t>(step.buffer)) + 4 * step.word;
    uint32_t before = static_cast<uint32_t>(b.random());
    uint32_t data = static_cast<uint32_t>(b.random());
    uint32_t mask = (step.size ? 0xFFFFu : 0xFFu) << (8 * step.lane);
    uint32_t expect = (before & ~mask) | (data & mask);
    b.expect_write(addr, before, false, what);

    Held held = reset_under(b, {write_beat(addr + step.lane, data, step.size)},
                            {read_beat(addr), read_beat(AL_RX_ERROR_OFFSET)});
    b.note("%s: address phase in cycle %" PRIu64 ", reset from %" PRIu64 ", data phase ended in %" PRIu64, what,
           held.done[0].addr_cycle, held.reset_start, held.done[0].data_cycle);
    expect_quiet_start(b, held, what);
    const Beat& write = held.done[0];
    if (held.reset_start != write.addr_cycle + 1)
      b.fail("%s: bench: reset began in cycle %" PRIu64 ", not the first data-phase cycle", what, held.reset_start);
    if (write.error) b.fail("%s: held write got ERROR", what);
    if (write.data_cycle != b.reset_end() + 1)
      b.fail("%s: data phase ended in cycle %" PRIu64 ", expected %" PRIu64 " (one wait state after reset ends in %" PRIu64
             ")", what, write.data_cycle, b.reset_end() + 1, b.reset_end());
    if (held.done[1].error || held.done[1].rdata != expect)
      b.fail("%s: word reads 0x%08x after reset, expected 0x%08x (0x%08x before)", what, held.done[1].rdata, expect,
             before);
    if (held.done[2].rdata != 0) b.fail("%s: ERROR reads 0x%02x after reset", what, held.done[2].rdata);
    h.forget(step.buffer, 4 * (step.word + 1));
  }
  b.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE, false, "IRQ_ENABLE");
  h.check_buffer(0, "buffer 0 after the held writes");
  h.check_buffer(1, "buffer 1 after the held writes");
}

// A buffer read whose address phase meets a word write's data phase waits one cycle; reset begins
// in that cycle. The read starts its RAM read when reset ends, so it ends one cycle later with the
// word the write left.
void reset_read_after_write(Bench& b) {
  Host h(b);
  h.init();
  for (int buffer = 0; buffer < 2; buffer++) {
    char what[64];
    std::snprintf(what, sizeof what, "read after write in buffer %d", buffer);
    uint32_t addr = AL_RX_BUF_OFFSET(static_cast<uint32_t>(buffer)) + 4 * (17 + 90 * static_cast<uint32_t>(buffer));
    uint32_t value = static_cast<uint32_t>(b.random());
    Held held = reset_under(b, {write_beat(addr, value), read_beat(addr)}, {read_beat(addr), read_beat(AL_RX_ERROR_OFFSET)});
    const Beat& write = held.done[0];
    const Beat& read = held.done[1];
    b.note("%s: read's address phase in cycle %" PRIu64 ", reset from %" PRIu64 ", data phase ended in %" PRIu64, what,
           read.addr_cycle, held.reset_start, read.data_cycle);
    expect_quiet_start(b, held, what);
    if (write.error || write.data_cycle != read.addr_cycle)
      b.fail("%s: bench: the write's data phase (cycle %" PRIu64 ") does not meet the read's address phase", what,
             write.data_cycle);
    if (read.error) b.fail("%s: held read got ERROR", what);
    if (read.data_cycle != b.reset_end() + 1)
      b.fail("%s: held read ended in cycle %" PRIu64 ", expected %" PRIu64 ", one wait after its RAM read starts at the end "
             "of reset", what, read.data_cycle, b.reset_end() + 1);
    if (read.rdata != value) b.fail("%s: held read returns 0x%08x, the write left 0x%08x", what, read.rdata, value);
    if (held.done[2].error || held.done[2].rdata != value)
      b.fail("%s: word reads 0x%08x after reset, expected 0x%08x", what, held.done[2].rdata, value);
    if (held.done[3].rdata != 0) b.fail("%s: ERROR reads 0x%02x after reset", what, held.done[3].rdata);
    h.forget(buffer, 4 * (18 + 90 * static_cast<size_t>(buffer)));
  }
  h.check_buffer(0, "buffer 0 after the held reads");
  h.check_buffer(1, "buffer 1 after the held reads");
}

// Another slave's data phase waits from before reset through its last cycle and ends in the first
// cycle after it, where the block's own address phase is taken
void reset_other_slave(Bench& b) {
  Host h(b);
  h.init();
  for (int ahead = 0; ahead < 3; ahead += 2) {
    char what[64];
    std::snprintf(what, sizeof what, "other slave waiting %d cycles before reset", ahead);
    b.expect_write(AL_RX_W_ACQ_OFFSET, 0x00040404, false, "W_ACQ");
    b.expect_write(AL_RX_W_LEAD_OFFSET, 0x155, false, "W_LEAD");

    Beat other = read_beat(0x0F0);
    other.sel = false;
    std::vector<Beat> mine = {read_beat(AL_RX_W_ACQ_OFFSET), write_beat(AL_RX_W_LEAD_OFFSET, 0x2AA),
                              read_beat(AL_RX_W_LEAD_OFFSET), read_beat(AL_RX_STATUS_OFFSET)};
    std::vector<Beat> done(1 + mine.size());
    size_t next = 0;
    uint64_t reset_start = 0;
    b.stream(
        [&](Beat& beat) {
          if (next == 1) {
            b.set_other_waits(1.0);
            b.idle(static_cast<uint64_t>(ahead));
            reset_start = b.cycle();
            b.reset(kResetCycles);
            b.set_other_waits(0.0);
          }
          if (next > mine.size()) return false;
          beat = next == 0 ? other : mine[next - 1];
          next++;
          return true;
        },
        [&](const Beat& beat, size_t index) { done[index] = beat; });

    b.note("%s: other slave's address phase in cycle %" PRIu64 ", reset %" PRIu64 " to %" PRIu64 ", its data phase ended in %" PRIu64,
           what, done[0].addr_cycle, reset_start, b.reset_end() - 1, done[0].data_cycle);
    if (b.reset_start() != reset_start) b.fail("%s: bench: reset began in cycle %" PRIu64, what, b.reset_start());
    if (b.reset_start_ready() || b.reset_start_resp())
      b.fail("%s: first reset cycle has o_hreadyout %d, o_hresp %d", what, b.reset_start_ready(), b.reset_start_resp());
    if (done[0].data_cycle != b.reset_end())
      b.fail("%s: bench: other slave's data phase ended in cycle %" PRIu64 ", reset ended with %" PRIu64, what,
             done[0].data_cycle, b.reset_end());
    if (done[1].addr_cycle != b.reset_end())
      b.fail("%s: first access's address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64, what,
             done[1].addr_cycle, b.reset_end());
    for (size_t k = 1; k < done.size(); k++) {
      if (done[k].error) b.fail("%s: access 0x%03x after reset got ERROR", what, done[k].addr);
    }
    if (done[1].rdata != AL_RX_W_ACQ_RESET)
      b.fail("%s: W_ACQ reads 0x%08x in the first cycle after reset, expected 0x%08x", what, done[1].rdata,
             AL_RX_W_ACQ_RESET);
    if (done[3].rdata != 0x2AA) b.fail("%s: W_LEAD reads 0x%03x after its write, expected 0x2aa", what, done[3].rdata);
    if (done[4].rdata != 0) b.fail("%s: STATUS reads 0x%02x after reset", what, done[4].rdata);
  }
  b.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE, false, "IRQ_ENABLE");
  if (h.read_error(false) != 0) b.fail("ERROR set after the accesses around reset");
  h.check_buffer(0, "buffer 0 after the resets");
  h.check_buffer(1, "buffer 1 after the resets");
}

}  // namespace

void add_reset_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run) { list.push_back({name, std::move(run), "", 0}); };
  add("reset_acquisition", reset_acquisition);
  add("reset_estimate", reset_estimate);
  add("reset_phr", reset_phr);
  add("reset_payload", reset_payload);
  add("reset_data_first", [](Bench& b) { reset_after_sfd(b, {0}); });
  add("reset_data_phr0", [](Bench& b) { reset_after_sfd(b, {1, 40, 120, 250, 400}); });
  add("reset_held_records", reset_held_records);
  add("reset_subword_write", reset_subword_write);
  add("reset_read_after_write", reset_read_after_write);
  add("reset_other_slave", reset_other_slave);
}

}  // namespace rxtb
