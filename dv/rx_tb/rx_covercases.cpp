// Receiver top-level cover-point cases

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "rx_cases.h"

namespace rxtb {

namespace {

std::shared_ptr<ChannelSource> noise_only(Bench& b, uint64_t seed) {
  Air air;
  air.send_frame = false;
  air.noise = true;
  air.ebn0_db = 8.0;
  air.seed = seed;
  return source_at(b, beacon(128, 0, 128, 20, 0, 1, 1), 1, place(b, 0), air);
}

Expect expect_status(int status, bool pop = true) {
  Expect e;
  e.status = status;
  e.pop = pop;
  return e;
}

struct Run {
  std::shared_ptr<ChannelSource> source;
  Window w;
};

// A beacon window whose T_open keeps one phase to the ADC words and the cycles, so that a frame
// sent again later reaches the receiver sample for sample as before
Run start_aligned(Host& h, const al::Desc& d, const Air& air, int64_t open_to_first, const Composed* composed) {
  Bench& b = h.bench();
  Placement p;
  p.t_open = b.word_grid(b.now() + kLeadTime) + kWordUnits + 48;
  p.t_first = p.t_open + open_to_first;
  Run run;
  run.source = source_at(b, d, 1, p, air);
  if (composed) run.source->replace_chips(compose_chips(*composed), run.source->truth().t_first);
  b.set_source(run.source);
  run.w = h.start(window_at(d, p, open_to_first));
  return run;
}

Record finish_run(Host& h, Run& run, int status, int corrections = 0, bool pop = true) {
  Expect e;
  e.status = status;
  e.pop = pop;
  e.beacon = run.source;
  e.corrections = corrections;
  Record r;
  h.finish(run.w, e, &r);
  return r;
}

// Composed frames: the chips of the transmitter's model functions with chosen RS symbols inverted

// Bytes of the channel frame that source_at builds for payload seed 1
std::vector<uint8_t> sent_psdu(const al::Desc& d) { return al::psdu_bytes(d, payload_bytes(1, 1024).data(), 1); }

Composed composed_frame(const al::Desc& d) {
  Composed c;
  c.desc = d;
  c.phr_bits = al::phr_bits(d);
  c.payload_chips = d.sym_len == al::kSym512 ? 512 : 128;
  c.psdu = sent_psdu(d);
  return c;
}

Run run_composed(Host& h, const Composed& c, int status, int corrections, const char* what, bool pop = true) {
  Bench& b = h.bench();
  Air air;
  air.tau = 64.0 * fraction(b);
  air.carrier_phase = 6.283 * fraction(b);
  b.note("%s: %s", what, mode_name(c.desc));
  Run run = start_aligned(h, c.desc, air, -60 * kSym, &c);
  h.watch(run.w, end_limit(b, *run.source));
  finish_run(h, run, status, corrections, pop);
  return run;
}

// Coded payload symbols of the frame, refused unless they form exactly one RS codeword
size_t one_codeword(Bench& b, const Composed& c) {
  size_t coded = al::payload_symbols(c.psdu).size();
  if (coded > 63 || coded <= 8) b.fail("PSDU of %zu bytes gives %zu coded symbols, not one codeword", c.psdu.size(), coded);
  return coded;
}

// RS block with exactly four corrections

void rs_four_corrections(Bench& b) {
  Host h(b);
  h.init();

  // Full codeword of 55 data symbols: two data, one parity and the last data symbol wrong
  al::Desc full = beacon(128, 0, 128, 41, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 1);
  Composed c = composed_frame(full);
  size_t coded = one_codeword(b, c);
  if (coded != 63) b.fail("41-byte PSDU gives %zu coded symbols, expected a full codeword of 63", coded);
  c.corrupt_symbols = {0, 23, 54, 60};
  run_composed(h, c, AL_RX_OK, 4, "four symbol errors in a full payload codeword");

  // Shortened codeword of a 20-byte PSDU, errors at both ends
  al::Desc shortened = beacon(128, 1, 128, 20, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 0);
  c = composed_frame(shortened);
  coded = one_codeword(b, c);
  c.corrupt_symbols = {0, 1, static_cast<int>(coded) - 2, static_cast<int>(coded) - 1};
  run_composed(h, c, AL_RX_OK, 4, "four symbol errors in a shortened payload codeword");

  // Four of the PHR's twelve coded symbols wrong, payload clean
  al::Desc phr = beacon(128, 1, 128, 12, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 1);
  c = composed_frame(phr);
  c.corrupt_phr = {0, 4, 7, 11};
  run_composed(h, c, AL_RX_OK, 4, "four symbol errors in the PHR codeword");
}

// Five symbol errors in one codeword: CRC_ERROR, bytes not predicted
void rs_five_errors(Bench& b) {
  Host h(b);
  h.init();
  const struct {
    int chips;
    int burst;
    int psdu;
    std::vector<int> errors;
  } frames[] = {{128, 1, 20, {2, 9, 15, 26, 33}}, {512, 0, 41, {0, 14, 28, 42, 62}}};
  for (const auto& frame : frames) {
    al::Desc d = beacon(frame.chips, frame.burst, 128, frame.psdu, static_cast<int>(b.random() % 18), sfd_of(b),
                        seed_of(b), frame.burst);
    Composed c = composed_frame(d);
    one_codeword(b, c);
    c.corrupt_symbols = frame.errors;
    Run run = run_composed(h, c, AL_RX_CRC_ERROR, 0, "five symbol errors in one payload codeword", false);
    Record r = h.read_record();
    b.note("CRC_ERROR record counts %d RS corrections", r.corrections);
    h.forget(run.w.buffer, c.psdu.size());
    h.check_buffer(run.w.buffer, "words after a CRC_ERROR PSDU");
    h.pop();
  }
}

// Timing steps

// Sample steps that a grid kept on the nearest ADC sample to the first path's peak makes between
// two chips, from the channel's placement of the pulses (negative: early)
int grid_steps(const Bench& b, const ChannelSource& s, size_t from, size_t to, double* drift) {
  double delay = s.config().tau + s.config().paths[0].delay + al_channel::kPulsePeakUnits;
  auto peak = [&](size_t chip) {
    double sent = static_cast<double>(s.truth().t_first) + 64.0 * static_cast<double>(chip) + delay;
    return s.to_bench(sent) - static_cast<double>(b.adc_phase());
  };
  double start = peak(from);
  double end = peak(to);
  int64_t nominal = 2 * static_cast<int64_t>(to - from);
  *drift = end - start - kSampleUnits * static_cast<double>(nominal);
  int64_t first = std::llround(start / kSampleUnits);
  int64_t last = std::llround(end / kSampleUnits);
  return static_cast<int>(last - first - nominal);
}

void timing_step(Bench& b, int chips, int burst, int psdu, double ppm) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(chips, burst, 128, psdu, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), burst);
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_phase = 6.283 * fraction(b);
  x.air.carrier_ppm = ppm;
  x.air.clock_ppm = ppm;
  x.open_to_first = -60 * kSym - 4321;
  x.payload_seed = 1;

  // Expected steps from the channel's truth, before and after the RMARKER
  std::shared_ptr<ChannelSource> source;
  receive(h, x, &source);
  const al_channel::Truth& truth = source->truth();
  size_t first_symbol = 61;
  size_t last_chip = truth.chips.size() - 1;
  double drift_preamble = 0.0;
  double drift_frame = 0.0;
  int steps_preamble = grid_steps(b, *source, 508 * first_symbol, truth.rmarker_chip, &drift_preamble);
  int steps_frame = grid_steps(b, *source, truth.rmarker_chip, last_chip, &drift_frame);
  int direction = ppm > 0 ? -1 : 1;
  b.note("path drifts %.1f units from preamble symbol %zu to the RMARKER and %.1f units from there to the last chip, "
         "so the grid must step %d and %d samples %s",
         drift_preamble, first_symbol, drift_frame, std::abs(steps_preamble), std::abs(steps_frame),
         direction < 0 ? "early" : "late");
  if (steps_frame * direction < 2 || steps_preamble * direction < 0)
    b.fail("the frame needs %d steps after the RMARKER and %d before it, expected at least 2 %s after it", steps_frame,
           steps_preamble, direction < 0 ? "early" : "late");
  h.figures().print("timing step");
  if (h.figures().received != 1) b.fail("beacon not received");
}

// Carrier at -40 ppm with the clock at +40 ppm, the corner the offsets cases leave out

void offsets_inverse(Bench& b, int chips) {
  Host h(b);
  h.init();
  for (int mode = 0; mode < 2; mode++) {
    Beacon x;
    x.desc = beacon(chips, mode, 128, 12, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), mode);
    x.air.tau = 64.0 * fraction(b);
    x.air.carrier_ppm = -40.0;
    x.air.clock_ppm = 40.0;
    x.air.carrier_phase = 6.283 * fraction(b);
    x.payload_seed = b.random();
    receive(h, x);
  }
  h.figures().print("inverse offsets");
  if (h.figures().received != 2) b.fail("%d of 2 beacons received", h.figures().received);
}

// Cycle of the ADC word that holds the PHR's last chip
uint64_t phr_word(const Bench& b, const ChannelSource& s) {
  size_t last = al::rmarker_chip_index(s.config().desc) + 78 * 512 - 1;
  double tap0 = static_cast<double>(s.t_first()) + al_channel::kChipUnits * static_cast<double>(last) + s.config().tau;
  return b.cycle_at(static_cast<double>(b.word_grid(static_cast<int64_t>(std::floor(s.to_bench(tap0))))));
}

// Transmitter enable in the cycle a window ends by its own event

void tx_en_end_events(Bench& b) {
  Host h(b);
  h.init();

  // Timeout: the enable rises in c_t - 1
  b.set_source(noise_only(b, 31));
  WindowConfig t;
  t.lead = 16;
  t.timeout = 6 * kSym;
  Window w = h.start(t);
  b.note("transmitter enable in the timeout cycle %" PRIu64, w.c_t - 1);
  b.schedule_tx_en(w.c_t - 1, true);
  h.watch(w, w.c_t + 2000);
  b.set_tx_en(false);
  h.finish(w, expect_status(AL_RX_TIMEOUT));

  // Stop: the enable rises in the cycle the stop is applied
  t.timeout = 20 * kSym;
  w = h.start(t);
  uint64_t planned = 0;
  uint64_t data_phase = 0;
  h.set_hook([&](Window& now) {
    if (planned == 0 && now.phase_now == kPhaseSearch && b.cycle() >= now.c_search + 400) {
      planned = b.cycle() + 2;
      b.schedule_tx_en(planned, true);
      h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP), [&](const Beat& done) {
        if (done.error) b.fail("RX_STOP got ERROR");
        data_phase = done.data_cycle;
      });
    }
  });
  h.watch(w, w.c_t + 2000);
  h.set_hook({});
  b.set_tx_en(false);
  b.note("transmitter enable in cycle %" PRIu64 ", stop data phase %" PRIu64, planned, data_phase);
  h.finish(w, expect_status(AL_RX_ABORTED));
  if (data_phase + 1 != planned) b.fail("stop data phase %" PRIu64 ", planned %" PRIu64, data_phase, planned - 1);
  if (w.c_e != planned) b.fail("window ended in %" PRIu64 ", expected the stop's cycle %" PRIu64, w.c_e, planned);

  // PHR error: a frame measures the cycle of the decision, the same frame again gets the enable in it
  al::Desc base = beacon(128, 1, 128, 10, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 1);
  Composed c;
  c.desc = base;
  c.phr_only = true;
  al::Desc announced = base;
  announced.burst_mode = 0;
  c.phr_bits = al::phr_bits(announced);
  Air air;
  air.tau = 64.0 * fraction(b);
  Run first = start_aligned(h, base, air, -60 * kSym, &c);
  h.watch(first.w, end_limit(b, *first.source));
  Record phr_error = finish_run(h, first, AL_RX_PHR_ERROR);
  int64_t gap = static_cast<int64_t>(first.w.c_e) - static_cast<int64_t>(first.w.c_r);
  b.note("PHR error decided %" PRId64 " cycles after the ADC word of the PHR's last chip, record length %d",
         static_cast<int64_t>(first.w.c_e) - static_cast<int64_t>(phr_word(b, *first.source)), phr_error.length);
  Run second = start_aligned(h, base, air, -60 * kSym, &c);
  uint64_t rise = second.w.c_r + static_cast<uint64_t>(gap);
  b.note("PHR error %" PRId64 " cycles after the rise, transmitter enable in cycle %" PRIu64 " of the repeat", gap, rise);
  b.allow_tx_en_hold(true);
  b.schedule_tx_en(rise, true);
  h.watch(second.w, end_limit(b, *second.source));
  b.set_tx_en(false);
  b.allow_tx_en_hold(false);
  finish_run(h, second, AL_RX_PHR_ERROR);
  if (second.w.c_e != rise)
    b.fail("repeated frame ended in cycle %" PRIu64 ", not in the enable's cycle %" PRIu64, second.w.c_e, rise);

  // PHR without payload: the enable in the cycle of the decision leaves the reception alone
  al::Desc bare = beacon(128, 0, 128, 0, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 0);
  air.tau = 64.0 * fraction(b);
  first = start_aligned(h, bare, air, -60 * kSym, nullptr);
  h.watch(first.w, end_limit(b, *first.source));
  finish_run(h, first, AL_RX_OK);
  if (!first.w.fell) {
    b.fail("o_rx_en did not fall for the PHR-only frame");
    return;
  }
  gap = static_cast<int64_t>(first.w.fall - 1) - static_cast<int64_t>(first.w.c_r);
  b.note("PHR without payload decided %" PRId64 " cycles after the ADC word of the PHR's last chip",
         static_cast<int64_t>(first.w.fall - 1) - static_cast<int64_t>(phr_word(b, *first.source)));
  second = start_aligned(h, bare, air, -60 * kSym, nullptr);
  rise = second.w.c_r + static_cast<uint64_t>(gap);
  b.note("PHR decided %" PRId64 " cycles after the rise, transmitter enable in cycle %" PRIu64 " of the repeat", gap,
         rise);
  b.allow_tx_en_hold(true);
  b.schedule_tx_en(rise, true);
  h.watch(second.w, end_limit(b, *second.source));
  b.set_tx_en(false);
  b.allow_tx_en_hold(false);
  finish_run(h, second, AL_RX_OK);
  if (!second.w.fell || second.w.fall != rise + 1)
    b.fail("o_rx_en fell in cycle %" PRIu64 ", expected %" PRIu64 " after the decision in the enable's cycle",
           second.w.fall, rise + 1);
}

// Transmitter enable in the cycle the window takes the frame's last chip, and one cycle before it
void tx_en_last_chip(Bench& b) {
  Host h(b);
  h.init();
  al::Desc d = beacon(128, 1, 128, 16, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 1);
  Air air;
  air.tau = 64.0 * fraction(b);
  air.carrier_phase = 6.283 * fraction(b);

  // The last chip's cycle is the last with o_rx_en high, DECODE following
  Run first = start_aligned(h, d, air, -60 * kSym, nullptr);
  h.watch(first.w, end_limit(b, *first.source));
  finish_run(h, first, AL_RX_OK);
  if (!first.w.fell || !first.w.saw(kPhaseDecode)) {
    b.fail("the reference frame did not reach DECODE with o_rx_en falling");
    return;
  }
  int64_t gap = static_cast<int64_t>(first.w.fall - 1) - static_cast<int64_t>(first.w.c_r);
  b.note("last chip taken %" PRId64 " cycles after the rise", gap);

  // Enable in that cycle: the window goes on to DECODE
  Run second = start_aligned(h, d, air, -60 * kSym, nullptr);
  uint64_t rise = second.w.c_r + static_cast<uint64_t>(gap);
  b.schedule_tx_en(rise, true);
  h.watch(second.w, end_limit(b, *second.source));
  b.set_tx_en(false);
  finish_run(h, second, AL_RX_OK);
  if (!second.w.fell || second.w.fall != rise + 1)
    b.fail("o_rx_en fell in cycle %" PRIu64 " with the enable in %" PRIu64 ", expected %" PRIu64, second.w.fall, rise,
           rise + 1);

  // One cycle earlier: BLOCKED in that cycle
  Run third = start_aligned(h, d, air, -60 * kSym, nullptr);
  rise = third.w.c_r + static_cast<uint64_t>(gap) - 1;
  b.schedule_tx_en(rise, true);
  h.watch(third.w, end_limit(b, *third.source));
  b.set_tx_en(false);
  finish_run(h, third, AL_RX_BLOCKED);
  if (third.w.c_e != rise) b.fail("window ended in cycle %" PRIu64 ", expected the enable's cycle %" PRIu64, third.w.c_e, rise);
}

// Reset in mid-traffic

// Registers that reset must clear or restore, except IRQ_ENABLE, IRQ_STATUS and ERROR, which
// the first access may set
void expect_reset_state(Bench& b, const char* phase) {
  struct Value {
    uint32_t addr;
    uint32_t value;
  };
  const Value values[] = {
      {AL_RX_STATUS_OFFSET, 0},        {AL_RX_REC_COUNT_OFFSET, 0},
      {AL_RX_REC_STATUS_OFFSET, 0},    {AL_RX_REC_TS_LO_OFFSET, 0},         {AL_RX_REC_TS_HI_OFFSET, 0},
      {AL_RX_REC_PATH_OFFSET, 0},      {AL_RX_REC_CFO_OFFSET, 0},           {AL_RX_W_PHY_OFFSET, AL_RX_W_PHY_RESET},
      {AL_RX_W_TIMEOUT_OFFSET, 0},     {AL_RX_W_ACQ_OFFSET, AL_RX_W_ACQ_RESET}, {AL_RX_W_CIR_OFFSET, AL_RX_W_CIR_RESET},
      {AL_RX_W_LEAD_OFFSET, 0},
  };
  for (const Value& v : values) {
    uint32_t value = b.expect_read(v.addr, false, "register after reset");
    if (value != v.value)
      b.fail("reset in %s: register 0x%03x reads 0x%08x, expected 0x%08x", phase, v.addr, value, v.value);
  }
}

void reset_in(Host& h, int phase) {
  Bench& b = h.bench();
  const char* name = phase_name(phase);

  // A stored record and an error bit for reset to clear
  b.set_source(noise_only(b, 40 + static_cast<uint64_t>(phase)));
  WindowConfig t;
  t.timeout = 2 * kSym;
  Window stored = h.start(t);
  h.watch(stored, stored.c_t + 2000);
  h.finish(stored, expect_status(AL_RX_TIMEOUT, false));
  std::vector<Beat> bad = {read_beat(0x01C)};
  b.transfer(bad);
  if (!bad[0].error) b.fail("unmapped read answered OKAY");

  // A beacon window, run into the phase
  Beacon x;
  x.desc = beacon(128, phase % 2, 128, phase == kPhaseData ? 60 : 20, static_cast<int>(b.random() % 18), sfd_of(b),
                  seed_of(b), phase % 2);
  x.air.tau = 64.0 * fraction(b);
  x.open_to_first = -60 * kSym;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, b.random(), p, x.air);
  b.set_source(source);
  Window w = h.start(window_at(x.desc, p, x.open_to_first));
  h.watch(w, end_limit(b, *source), [phase](const Window& now) { return now.phase_now == phase; });
  if (!w.saw(phase)) {
    b.fail("phase %s never seen", name);
    return;
  }
  if (phase == kPhaseSearch) b.idle(600);
  if (phase == kPhaseData) {
    const al_channel::Truth& truth = source->truth();
    double payload = source->to_bench(static_cast<double>(truth.t_first) +
                                      al_channel::kChipUnits * static_cast<double>(truth.payload_first_chip) +
                                      source->config().tau);
    b.run_until(b.cycle_at(payload) + 3000);
  }

  // The phase in the last cycle before reset
  uint32_t status = b.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS before reset");
  uint64_t last_before = b.last_beat().data_cycle;
  if (static_cast<int>(status & AL_RX_STATUS_PHASE_MASK) != phase)
    b.fail("STATUS reads %s in cycle %" PRIu64 " before the reset, expected %s",
           phase_name(static_cast<int>(status & AL_RX_STATUS_PHASE_MASK)), last_before, name);
  uint64_t reset_start = b.cycle();
  b.note("reset in %s from cycle %" PRIu64 " (window start %" PRIu64 ", buffer %d)", name, reset_start, w.c_d,
         w.buffer);
  b.reset(3);

  // The first access, with its address phase in the first cycle after reset
  std::vector<Beat> first;
  uint32_t irq_enable = 0;
  uint32_t error_expected = 0;
  switch (phase) {
    case kPhaseSearch:
      first = {read_beat(AL_RX_STATUS_OFFSET)};
      break;
    case kPhaseSfd:
      first = {write_beat(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE)};
      irq_enable = AL_RX_IRQ_DONE;
      break;
    case kPhaseData:
      first = {read_beat(AL_RX_BUF_OFFSET(static_cast<uint32_t>(w.buffer)) + 0x3FC)};
      break;
    default:
      first = {write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START)};
      error_expected = AL_RX_ERROR_CONFIG_INVALID;
      break;
  }
  b.transfer(first);
  const Beat& access = first[0];
  if (access.addr_cycle != b.reset_end())
    b.fail("first access has its address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64,
           access.addr_cycle, b.reset_end());
  bool want_error = error_expected != 0;
  if (access.error != want_error)
    b.fail("reset in %s: first access 0x%03x answered %s", name, access.addr, access.error ? "ERROR" : "OKAY");
  if (phase == kPhaseSearch && access.rdata != 0) b.fail("STATUS in the first cycle after reset reads 0x%08x", access.rdata);

  // Outputs idle: IDLE transfers answered zero-wait OKAY, no o_rx_en or o_irq since reset began
  std::vector<Beat> idle(24);
  for (Beat& beat : idle) beat.trans = kIdle;
  b.transfer(idle);
  b.idle(40);
  for (const Edge& e : b.rx_en_edges()) {
    if (e.cycle > reset_start && e.level) b.fail("o_rx_en rose in cycle %" PRIu64 " after reset in %s", e.cycle, name);
  }
  for (const Edge& e : b.irq_edges()) {
    if (e.cycle > reset_start && e.level) b.fail("o_irq rose in cycle %" PRIu64 " after reset in %s", e.cycle, name);
  }
  if (b.rx_en() || b.irq()) b.fail("o_rx_en %d, o_irq %d after reset in %s", b.rx_en(), b.irq(), name);

  // Registers, records and buffers
  expect_reset_state(b, name);
  uint32_t irq_status = b.expect_read(AL_RX_IRQ_STATUS_OFFSET, false, "IRQ_STATUS");
  uint32_t irq_status_expected = error_expected != 0 ? AL_RX_IRQ_ERROR : 0;
  if (irq_status != irq_status_expected)
    b.fail("IRQ_STATUS reads 0x%08x after reset in %s, expected 0x%08x", irq_status, name, irq_status_expected);
  uint32_t enable = b.expect_read(AL_RX_IRQ_ENABLE_OFFSET, false, "IRQ_ENABLE");
  if (enable != irq_enable) b.fail("IRQ_ENABLE reads 0x%08x after reset in %s, expected 0x%08x", enable, name, irq_enable);
  uint32_t error = h.read_error(true);
  if (error != error_expected) b.fail("ERROR reads 0x%02x after reset in %s, expected 0x%02x", error, name, error_expected);
  h.reset_model();
  h.forget(w.buffer, static_cast<size_t>(x.desc.psdu_len));
  h.check_buffer(0, "buffer 0 after reset");
  h.check_buffer(1, "buffer 1 after reset");
  h.init();
}

void reset_phases(Bench& b) {
  Host h(b);
  h.init();
  for (int phase : {kPhaseSearch, kPhaseSfd, kPhaseData, kPhaseDecode}) reset_in(h, phase);

  // A beacon received after the last reset
  Beacon y;
  y.desc = beacon(128, 1, 128, 14, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b), 0);
  y.air.tau = 64.0 * fraction(b);
  y.open_to_first = -60 * kSym;
  receive(h, y);
  h.figures().print("after reset");
  if (h.figures().received != 1) b.fail("beacon after reset not received");
}

}  // namespace

void add_cover_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers) {
    list.push_back({name, std::move(run), covers, 0});
  };
  add("rs_four_corrections", rs_four_corrections, "");
  add("rs_five_errors", rs_five_errors, "");
  add("timing_step_early", [](Bench& b) { timing_step(b, 128, 1, 30, 40.0); }, "row 13");
  add("timing_step_late", [](Bench& b) { timing_step(b, 512, 0, 20, -40.0); }, "row 13");
  add("offsets_inverse_512", [](Bench& b) { offsets_inverse(b, 512); }, "row 13");
  add("offsets_inverse_128", [](Bench& b) { offsets_inverse(b, 128); }, "row 13");
  add("tx_en_end_events", tx_en_end_events, "row 17");
  add("tx_en_last_chip", tx_en_last_chip, "row 17");
  add("reset_phases", reset_phases, "");
}

}  // namespace rxtb
