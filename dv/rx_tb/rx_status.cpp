// Receiver top-level cases for every record status

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "rx_cases.h"

namespace rxtb {

namespace {

// A noise-only source at the noise level of a 20-byte beacon at 8 dB
std::shared_ptr<ChannelSource> noise_source(Bench& b, uint64_t seed) {
  Air air;
  air.send_frame = false;
  air.noise = true;
  air.ebn0_db = 8.0;
  air.seed = seed;
  Placement p = place(b, 0);
  return source_at(b, beacon(512, 1, 128, 20, 0, 1, 1), 1, p, air);
}

// Receiver time of the last composed chip on the only path
double last_chip_time(const ChannelSource& s) {
  double tap0 = static_cast<double>(s.t_first()) + al_channel::kChipUnits * static_cast<double>(s.chip_count() - 1);
  return s.to_bench(tap0 + s.config().tau);
}

// The window must end within the record bound of the ADC word that holds a last chip
void check_end(Bench& b, const Window& w, double last_chip, const char* what) {
  uint64_t c_word = b.cycle_at(static_cast<double>(b.word_grid(static_cast<int64_t>(std::floor(last_chip)))));
  int64_t gap = static_cast<int64_t>(w.c_e) - static_cast<int64_t>(c_word);
  b.note("%s: window ended %" PRId64 " cycles after the ADC word of the last chip", what, gap);
  if (gap > kRecordLatencyMax)
    b.fail("%s: window ended %" PRId64 " cycles after the last chip's word, more than %d", what, gap,
           kRecordLatencyMax);
}

// A composed beacon: the channel frame of desc, its chips replaced
std::shared_ptr<ChannelSource> composed_source(Bench& b, const Composed& c, const Placement& p, const Air& air) {
  auto source = source_at(b, c.desc, 1, p, air);
  source->replace_chips(compose_chips(c), source->truth().t_first);
  return source;
}

Window run_composed(Host& h, const Composed& c, int status, const char* what, int corrections = 0) {
  Bench& b = h.bench();
  Air air;
  air.tau = 64.0 * fraction(b);
  Placement p = place(b, 2 * kSym);
  auto source = composed_source(b, c, p, air);
  b.set_source(source);
  b.note("%s", what);
  WindowConfig cfg = window_at(c.desc, p, 2 * kSym);
  Window w = h.start(cfg);
  h.watch(w, b.cycle_at(last_chip_time(*source)) + kRecordLatencyMax + 40000);
  Expect e;
  e.status = status;
  e.beacon = source;
  e.corrections = corrections;
  h.finish(w, e);
  check_end(b, w, last_chip_time(*source), what);
  return w;
}

// TIMEOUT

void timeout(Bench& b) {
  Host h(b);
  h.init();

  // Noise, immediate window
  b.set_source(noise_source(b, 7));
  WindowConfig c;
  c.lead = 20;
  c.timeout = 30 * kSym;
  Window w = h.start(c);
  h.watch(w, w.c_t + 4000);
  Expect e;
  e.status = AL_RX_TIMEOUT;
  h.finish(w, e);

  // At-time window with a timeout that is no whole number of cycles
  c.at_time = true;
  c.t_open = b.now() + 3000 * kUnitsPerCycle + 37;
  c.lead = 100;
  c.timeout = 5 * kSym + 37;
  w = h.start(c);
  h.watch(w, w.c_t + 4000);
  h.finish(w, e);

  // No timeout and no lead: o_rx_en high for one cycle
  b.set_source(std::make_shared<SilentSource>());
  c.at_time = false;
  c.lead = 0;
  c.timeout = 0;
  w = h.start(c);
  h.watch(w, w.c_t + 4000);
  h.finish(w, e);
  if (w.rose && w.fell && w.fall - w.rise != 1) b.fail("o_rx_en high for %" PRIu64 " cycles, expected 1", w.fall - w.rise);

  // At-time window already past when started: rises at once with a shorter lead
  c.at_time = true;
  c.t_open = b.now() - 500;
  c.lead = 30;
  c.timeout = 2 * kSym;
  w = h.start(c);
  h.watch(w, w.c_t + 4000);
  if (w.c_r != w.c_d + kStartLatency) b.fail("past T_open: expected rise computed as %" PRIu64, w.c_r);
  h.finish(w, e);
}

// SFD_TIMEOUT

void sfd_timeout_stop(Bench& b) {
  Host h(b);
  h.init();
  Air air;
  air.tau = 64.0 * fraction(b);
  al::Desc d = beacon(512, 0, 256, 20, 4, 0x0F, 0x0555);
  Placement p = place(b, 2 * kSym);
  auto source = source_at(b, d, 3, p, air);
  source->cut_at_chip(static_cast<size_t>(508 * d.preamble_len));
  b.set_source(source);
  b.note("preamble of %d symbols that stops without an SFD", d.preamble_len);
  WindowConfig c = window_at(d, p, 2 * kSym);
  Window w = h.start(c);
  h.watch(w, w.c_search + (kSfdLimitSymbols + 300) * kSym / kUnitsPerCycle);
  Expect e;
  e.status = AL_RX_SFD_TIMEOUT;
  h.finish(w, e);
  if (!w.saw(kPhaseSfd)) b.fail("the preamble was never locked");
}

void sfd_timeout_limit(Bench& b) {
  Host h(b);
  h.init();

  // A preamble longer than the limit and no SFD
  Composed c;
  c.desc = beacon(128, 1, 1024, 20, 13, 0x33, 0x0777);
  c.preamble_symbols = 1150;
  c.sfd = false;
  Air air;
  air.tau = 64.0 * fraction(b);
  air.carrier_ppm = -25.0;
  air.clock_ppm = -25.0;
  Placement p = place(b, 3 * kSym);
  auto source = composed_source(b, c, p, air);
  b.set_source(source);
  b.note("preamble of %d symbols without an SFD", c.preamble_symbols);
  WindowConfig cfg = window_at(c.desc, p, 3 * kSym);
  Window w = h.start(cfg);
  h.watch(w, w.c_search + (kSfdLimitSymbols + 200) * kSym / kUnitsPerCycle);
  Expect e;
  e.status = AL_RX_SFD_TIMEOUT;
  h.finish(w, e);
  if (!w.saw(kPhaseSfd)) {
    b.fail("the preamble was never locked");
    return;
  }

  // Window sample 0 and the limit sample d + N + 1,040 for the earliest and latest detecting symbol:
  // the detecting integration holds the window symbol of the first preamble chip, and lock comes
  // after it and the verify integration
  int64_t n = (cfg.acq & AL_RX_W_ACQ_SYMBOLS_MASK) >> AL_RX_W_ACQ_SYMBOLS_SHIFT;
  int64_t n_v = (cfg.acq & AL_RX_W_ACQ_VERIFY_MASK) >> AL_RX_W_ACQ_VERIFY_SHIFT;
  int64_t sample0 = b.adc_phase() + ((w.t_open - b.adc_phase() + kSampleUnits - 1) / kSampleUnits) * kSampleUnits;
  int64_t lock_symbol = (b.time_of(w.first(kPhaseSfd)) - sample0) / kSym;
  double first_chip = source->to_bench(static_cast<double>(source->t_first()) + source->config().tau);
  int64_t first_symbol = (static_cast<int64_t>(std::floor(first_chip)) - sample0) / kSym;
  auto limit_cycle = [&](int64_t d) {
    int64_t t = sample0 + kSampleUnits * 1016 * (d + n + kSfdLimitSymbols);
    return b.cycle_at(static_cast<double>(b.word_grid(t)));
  };
  int64_t d_first = std::max<int64_t>(0, first_symbol - n + 1);
  int64_t d_last = std::max<int64_t>(d_first, lock_symbol - n - n_v);
  uint64_t earliest = limit_cycle(d_first);
  uint64_t latest = limit_cycle(d_last) + 64;
  b.note("first preamble chip in window symbol %" PRId64 ", lock in window symbol %" PRId64 ", so d from %" PRId64
         " to %" PRId64 "; end in cycle %" PRIu64 ", limit between %" PRIu64 " and %" PRIu64,
         first_symbol, lock_symbol, d_first, d_last, w.c_e, earliest, latest);
  if (w.c_e < earliest || w.c_e > latest)
    b.fail("SFD_TIMEOUT in cycle %" PRIu64 ", outside %" PRIu64 " to %" PRIu64, w.c_e, earliest, latest);
}

// PHR_ERROR

void phr_error_modes(Bench& b) {
  Host h(b);
  h.init();
  al::Desc base = beacon(128, 0, 128, 10, 6, 0xC3, 0x1357);

  // A PHR announcing 32-chip symbols, sent at 512 chips
  Composed c;
  c.desc = base;
  c.phr_only = true;
  al::Desc announced = base;
  announced.sym_len = al::kSym32;
  c.phr_bits = al::phr_bits(announced);
  run_composed(h, c, AL_RX_PHR_ERROR, "PHR announcing 32-chip symbols");

  // PHRs announcing an STS before the PHR and after the payload
  announced = base;
  announced.sts_mode = al::kStsBeforePhr;
  c.phr_bits = al::phr_bits(announced);
  run_composed(h, c, AL_RX_PHR_ERROR, "PHR announcing an STS before the PHR");
  announced.sts_mode = al::kStsAfterPayload;
  announced.sts_segments = 1;
  c.phr_bits = al::phr_bits(announced);
  run_composed(h, c, AL_RX_PHR_ERROR, "PHR announcing an STS after the payload");
}

void phr_error_fields(Bench& b) {
  Host h(b);
  h.init();
  al::Desc base = beacon(128, 0, 128, 10, 6, 0xC3, 0x1357);
  Composed c;
  c.desc = base;
  c.phr_only = true;

  // A PHR announcing the other burst mode
  al::Desc announced = base;
  announced.burst_mode = 1;
  c.phr_bits = al::phr_bits(announced);
  run_composed(h, c, AL_RX_PHR_ERROR, "PHR announcing the other burst mode");

  // A PHR with five of its twelve coded symbols wrong
  c.phr_bits = al::phr_bits(base);
  c.corrupt_phr = {0, 3, 5, 8, 11};
  run_composed(h, c, AL_RX_PHR_ERROR, "PHR with five symbol errors");
}

void phr_error_rate(Bench& b) {
  Host h(b);
  h.init();

  // An ordinary 128-chip frame received by a window set for 512 chips
  Beacon x;
  x.desc = beacon(128, 1, 128, 8, 10, 0x99, 0x2468);
  x.air.tau = 64.0 * fraction(b);
  x.status = AL_RX_PHR_ERROR;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 5, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.symlen = AL_RX_SYMLEN_512;
  Window w = h.start(c);
  h.watch(w, end_limit(b, *source));
  Expect e;
  e.status = AL_RX_PHR_ERROR;
  e.beacon = source;
  h.finish(w, e);
}

// CRC_ERROR

void crc_error(Bench& b) {
  Host h(b);
  h.init();

  // A wrong FCS under good RS blocks: the bytes are kept as sent
  al::Desc d = beacon(512, 1, 128, 16, 8, 0x24, 0x0ACE);
  auto txbuf = payload_bytes(77, 1024);
  Composed c;
  c.desc = d;
  c.phr_bits = al::phr_bits(d);
  c.payload_chips = 512;
  c.psdu = al::psdu_bytes(d, txbuf.data(), 0);
  c.psdu.back() ^= 0x5A;
  Window w = run_composed(h, c, AL_RX_CRC_ERROR, "PSDU with a wrong FCS");
  h.expect_psdu(w.buffer, c.psdu, "bytes of a CRC_ERROR record");
  h.pop();

  // Six symbol errors in the first RS block
  al::Desc e = beacon(128, 0, 128, 30, 16, 0x0F, 0x7ACE);
  c.desc = e;
  c.phr_bits = al::phr_bits(e);
  c.payload_chips = 128;
  c.psdu = al::psdu_bytes(e, txbuf.data(), 0);
  c.corrupt_symbols = {1, 7, 12, 20, 33, 40};
  w = run_composed(h, c, AL_RX_CRC_ERROR, "RS block with six symbol errors");
  h.forget(w.buffer, c.psdu.size());
  h.check_buffer(w.buffer, "words after a CRC_ERROR PSDU");
  h.pop();
}

// Symbol errors that RS corrects: the PSDU arrives exact and the record counts them

void rs_corrections(Bench& b) {
  Host h(b);
  h.init();
  al::Desc d = beacon(128, 1, 128, 60, 4, 0x6C, 0x2B2B, 1);

  // The same bytes as the channel frame that the composed chips replace
  auto txbuf = payload_bytes(1, 1024);
  Composed c;
  c.desc = d;
  c.phr_bits = al::phr_bits(d);
  c.payload_chips = 128;
  c.psdu = al::psdu_bytes(d, txbuf.data(), 1);
  c.corrupt_phr = {1, 10};
  c.corrupt_symbols = {0, 30, 60, 63, 70, 80, 95};  // three in block 0, four in block 1
  size_t coded = al::payload_symbols(c.psdu).size();
  if (coded != 96) b.fail("expected 96 coded payload symbols in two blocks, the model gives %zu", coded);
  Window w = run_composed(h, c, AL_RX_OK, "two PHR and seven payload symbol errors", 9);
  (void)w;
}

// BLOCKED

void blocked_before_rise(Bench& b) {
  Host h(b);
  h.init();
  b.set_source(noise_source(b, 3));
  Expect e;
  e.status = AL_RX_BLOCKED;
  e.rise = false;

  // High in c_r - 1 alone
  WindowConfig c;
  c.lead = 30;
  c.timeout = 10 * kSym;
  Window w = h.start(c);
  b.schedule_tx_en(w.c_r - 1, true);
  b.schedule_tx_en(w.c_r, false);
  h.watch(w, w.c_t + 2000);
  h.finish(w, e);
  if (w.c_e != w.c_r - 1) b.fail("blocked at c_r - 1: window ended in %" PRIu64 ", expected %" PRIu64, w.c_e, w.c_r - 1);

  // High from long before an at-time window's rise
  c.at_time = true;
  c.t_open = b.now() + 2000 * kUnitsPerCycle;
  w = h.start(c);
  b.set_tx_en(true);
  h.watch(w, w.c_t + 2000);
  b.set_tx_en(false);
  h.finish(w, e);
  if (w.c_e != w.c_r - 1) b.fail("blocked before rise: window ended in %" PRIu64 ", expected %" PRIu64, w.c_e, w.c_r - 1);

  // Rising in c_r: o_rx_en high in c_r alone
  c.at_time = false;
  w = h.start(c);
  b.schedule_tx_en(w.c_r, true);
  b.schedule_tx_en(w.c_r + 50, false);
  h.watch(w, w.c_t + 2000);
  e.rise = true;
  h.finish(w, e);
  if (w.c_e != w.c_r) b.fail("blocked in c_r: window ended in %" PRIu64 ", expected %" PRIu64, w.c_e, w.c_r);
}

// Blocked in a phase: the transmitter enable rises offset cycles after the phase is first seen
void blocked_in(Host& h, int phase, uint64_t offset) {
  Bench& b = h.bench();
  Beacon x;
  x.desc = beacon(512, 1, 128, 20, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b));
  x.air.tau = 64.0 * fraction(b);
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 9, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.lead = 200;
  b.note("transmitter enable %" PRIu64 " cycles into %s", offset, phase_name(phase));
  Window w = h.start(c);
  uint64_t rise = 0;
  h.set_hook([&](Window& now) {
    if (rise == 0 && now.phase_now == phase) {
      rise = b.cycle() + offset;
      b.schedule_tx_en(rise, true);
    }
  });
  h.watch(w, end_limit(b, *source));
  h.set_hook({});
  b.set_tx_en(false);
  Expect e;
  e.status = AL_RX_BLOCKED;
  e.beacon = source;
  h.finish(w, e);
  if (rise == 0) {
    b.fail("phase %s never seen", phase_name(phase));
  } else if (w.c_e != rise) {
    b.fail("window ended in cycle %" PRIu64 ", expected the enable's cycle %" PRIu64, w.c_e, rise);
  }
}

void blocked_phases(Bench& b) {
  Host h(b);
  h.init();
  blocked_in(h, kPhaseLead, 20);
  blocked_in(h, kPhaseSearch, 700);
  blocked_in(h, kPhaseSfd, 3);
  blocked_in(h, kPhaseData, 1500);
}

// The transmitter enable in the decode tail leaves the reception alone
void decode_tail_tx_en(Bench& b) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(128, 0, 128, 40, 12, 0x71, 0x3030);
  x.air.tau = 64.0 * fraction(b);
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 11, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  Window w = h.start(c);
  bool raised = false;
  h.set_hook([&](Window& now) {
    if (!raised && now.phase_now == kPhaseDecode) {
      raised = true;
      b.set_tx_en(true);
    }
  });
  h.watch(w, end_limit(b, *source));
  h.set_hook({});
  b.set_tx_en(false);
  if (!raised) b.fail("DECODE never seen");
  Expect e;
  e.beacon = source;
  h.finish(w, e);
}

// The transmitter enable after the PHR's last chip and before the PHR is decided is held

uint64_t phr_end_word(Bench& b, const ChannelSource& s) {
  const al::Desc& d = s.config().desc;
  size_t last = al::rmarker_chip_index(d) + 78 * 512 - 1;
  double tap0 = static_cast<double>(s.truth().t_first) + al_channel::kChipUnits * static_cast<double>(last) +
                s.config().tau;
  return b.cycle_at(static_cast<double>(b.word_grid(static_cast<int64_t>(std::floor(s.to_bench(tap0))))));
}

void tx_en_phr_hold(Bench& b) {
  Host h(b);
  h.init();
  b.allow_tx_en_hold(true);
  struct Plan {
    int psdu;
    uint64_t after;
    int status;
  };
  const Plan plans[] = {{0, 4, AL_RX_OK}, {0, 40, AL_RX_OK}, {12, 4, AL_RX_BLOCKED}};
  for (const Plan& plan : plans) {
    Beacon x;
    x.desc = beacon(128, static_cast<int>(plan.after % 2), 128, plan.psdu, static_cast<int>(b.random() % 18), sfd_of(b),
                    seed_of(b), 1);
    x.air.tau = 64.0 * fraction(b);
    x.open_to_first = -60 * kSym;
    Placement p = place(b, x.open_to_first);
    auto source = source_at(b, x.desc, 17, p, x.air);
    b.set_source(source);
    Window w = h.start(window_at(x.desc, p, x.open_to_first));
    uint64_t word = phr_end_word(b, *source);
    uint64_t rise = word + plan.after;
    b.note("transmitter enable %" PRIu64 " cycles after the ADC word of the PHR's last chip, PSDU %d bytes",
           plan.after, plan.psdu);
    b.schedule_tx_en(rise, true);
    h.watch(w, end_limit(b, *source));
    b.set_tx_en(false);
    Expect e;
    e.status = plan.status;
    e.beacon = source;
    h.finish(w, e);
    b.note("window ended %" PRId64 " cycles after the ADC word of the PHR's last chip", static_cast<int64_t>(w.c_e) -
                                                                                           static_cast<int64_t>(word));
    if (plan.status == AL_RX_BLOCKED && w.c_e < rise)
      b.fail("window ended in cycle %" PRIu64 ", before the enable in %" PRIu64, w.c_e, rise);
  }
  b.allow_tx_en_hold(false);
}

// ABORTED

void aborted_in(Host& h, int phase, uint64_t offset) {
  Bench& b = h.bench();
  Beacon x;
  x.desc = beacon(128, 1, 128, 20, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b));
  x.air.tau = 64.0 * fraction(b);
  Placement p = place(b, x.open_to_first);
  if (phase == kPhasePending) p.t_open += 20000 * kUnitsPerCycle;
  auto source = source_at(b, x.desc, 13, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.lead = 300;
  b.note("stop %" PRIu64 " cycles into %s", offset, phase_name(phase));
  Window w = h.start(c);
  uint64_t data_phase = 0;
  bool sent = false;
  uint64_t seen = 0;
  h.set_hook([&](Window& now) {
    if (seen == 0 && now.phase_now == phase) seen = b.cycle();
    if (!sent && seen != 0 && b.cycle() >= seen + offset) {
      sent = true;
      Beat stop;
      stop.addr = AL_RX_CTRL_OFFSET;
      stop.write = true;
      stop.wdata = AL_RX_CTRL_STOP;
      h.inject(stop, [&](const Beat& done) {
        if (done.error) b.fail("RX_STOP got ERROR");
        data_phase = done.data_cycle;
      });
    }
  });
  h.watch(w, end_limit(b, *source) + 20000);
  h.set_hook({});
  Expect e;
  e.status = AL_RX_ABORTED;
  e.beacon = source;
  e.rise = phase != kPhasePending;
  h.finish(w, e);
  if (!sent) {
    b.fail("phase %s never seen", phase_name(phase));
  } else if (w.c_e != data_phase + 1) {
    b.fail("stop with data phase %" PRIu64 " ended the window in %" PRIu64 ", expected %" PRIu64, data_phase, w.c_e,
           data_phase + 1);
  }
}

void aborted_phases(Bench& b) {
  Host h(b);
  h.init();
  aborted_in(h, kPhasePending, 100);
  aborted_in(h, kPhaseLead, 10);
  aborted_in(h, kPhaseSearch, 900);
  aborted_in(h, kPhaseSfd, 2);
  aborted_in(h, kPhaseData, 2000);
  aborted_in(h, kPhaseDecode, 0);
}

// A stop applied in c_r - 1 keeps o_rx_en low
void aborted_before_rise(Bench& b) {
  Host h(b);
  h.init();
  b.set_source(noise_source(b, 5));
  WindowConfig c;
  c.lead = 40;
  c.timeout = 8 * kSym;
  Window w = h.start(c);
  uint64_t data_phase = 0;
  h.set_hook([&](Window& now) {
    if (b.cycle() == now.c_r - 3) {
      Beat stop;
      stop.addr = AL_RX_CTRL_OFFSET;
      stop.write = true;
      stop.wdata = AL_RX_CTRL_STOP;
      h.inject(stop, [&](const Beat& done) { data_phase = done.data_cycle; });
    }
  });
  h.watch(w, w.c_t + 2000);
  h.set_hook({});
  Expect e;
  e.status = AL_RX_ABORTED;
  e.rise = false;
  h.finish(w, e);
  if (data_phase != w.c_r - 2) b.fail("stop data phase %" PRIu64 ", planned %" PRIu64, data_phase, w.c_r - 2);
  if (w.c_e != w.c_r - 1) b.fail("window ended in %" PRIu64 ", expected %" PRIu64, w.c_e, w.c_r - 1);
}

// Record FIFO full

Window short_timeout(Host& h) {
  WindowConfig c;
  c.timeout = 2 * kSym;
  Window w = h.start(c);
  h.watch(w, w.c_t + 2000);
  return w;
}

void record_overflow(Bench& b) {
  Host h(b);
  h.init();
  b.set_source(noise_source(b, 11));
  Expect e;
  e.status = AL_RX_TIMEOUT;
  e.pop = false;
  for (int k = 0; k < 4; k++) {
    Window w = short_timeout(h);
    h.finish(w, e);
  }

  // A fifth record is dropped without DONE
  Window w = short_timeout(h);
  e.dropped = true;
  h.finish(w, e);

  // A received beacon with the FIFO full is dropped and its buffer released
  Beacon x;
  x.desc = beacon(128, 0, 128, 12, 3, 0x11, 0x0BAD);
  x.air.tau = 5.5;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 21, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  w = h.start(c);
  h.watch(w, end_limit(b, *source));
  Expect dropped;
  dropped.dropped = true;
  h.finish(w, dropped);
  if (h.held(0) || h.held(1)) b.fail("model holds a buffer after a dropped record");

  // The four stored records in order
  for (int k = 0; k < 4; k++) {
    Record r = h.read_record();
    if (!r.valid || r.status != AL_RX_TIMEOUT || r.buffer != 0)
      b.fail("record %d: valid %d, %s, buffer %d; expected a TIMEOUT record of buffer 0", k, r.valid,
             status_name(r.status), r.buffer);
    h.pop();
  }
  Record empty = h.read_record();
  for (uint32_t word : empty.words) {
    if (word != 0) b.fail("record registers read 0x%08x with the FIFO empty", word);
  }
  h.pop();
  if (b.expect_read(AL_RX_REC_COUNT_OFFSET, false, "REC_COUNT") != 0) b.fail("REC_COUNT not 0 after the pops");
}

// REC_POP in the cycle a record is written, on a full and on an empty FIFO
void record_pop_meet(Bench& b) {
  Host h(b);
  h.init();
  b.set_source(noise_source(b, 12));
  Expect e;
  e.status = AL_RX_TIMEOUT;
  e.pop = false;
  for (int k = 0; k < 4; k++) {
    Window w = short_timeout(h);
    h.finish(w, e);
  }
  for (int round = 0; round < 2; round++) {
    WindowConfig c;
    c.timeout = 2 * kSym;
    Window w = h.start(c);
    uint64_t pop_cycle = 0;
    h.set_hook([&](Window& now) {
      if (b.cycle() == now.c_t - 1) {
        Beat pop;
        pop.addr = AL_RX_REC_POP_OFFSET;
        pop.write = true;
        h.inject(pop, [&](const Beat& done) { pop_cycle = done.data_cycle; });
      }
    });
    h.watch(w, w.c_t + 2000);
    h.set_hook({});
    if (pop_cycle != w.c_t) b.fail("REC_POP data phase %" PRIu64 ", planned %" PRIu64, pop_cycle, w.c_t);
    h.model_pop();
    if (round == 0) {
      // Full FIFO: the pop frees the entry that the record takes
      h.finish(w, e);
      uint32_t error = h.read_error(true);
      if (error & AL_RX_ERROR_RECORD_OVF) b.fail("RECORD_OVF set when a pop met the record on a full FIFO");
      for (int k = 0; k < 4; k++) h.pop();
    } else {
      // Empty FIFO: the pop is ignored and the record is kept
      e.pop = true;
      h.finish(w, e);
    }
  }
}

}  // namespace

void add_status_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers) {
    list.push_back({name, std::move(run), covers, 0});
  };
  add("timeout", timeout, "");
  add("sfd_timeout_stop", sfd_timeout_stop, "row 15");
  add("sfd_timeout_limit", sfd_timeout_limit, "rows 15 and 20");
  add("phr_error_modes", phr_error_modes, "");
  add("phr_error_fields", phr_error_fields, "");
  add("phr_error_rate", phr_error_rate, "");
  add("crc_error", crc_error, "");
  add("rs_corrections", rs_corrections, "");
  add("blocked_before_rise", blocked_before_rise, "row 17");
  add("blocked_phases", blocked_phases, "row 17");
  add("decode_tail_tx_en", decode_tail_tx_en, "row 17");
  add("tx_en_phr_hold", tx_en_phr_hold, "row 17");
  add("aborted_phases", aborted_phases, "");
  add("aborted_before_rise", aborted_before_rise, "");
  add("record_overflow", record_overflow, "");
  add("record_pop_meet", record_pop_meet, "");
}

}  // namespace rxtb
