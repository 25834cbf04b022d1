// Receiver top-level cases of the poll filter

#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "rx_cases.h"

namespace rxtb {

namespace {

constexpr int kResetCycles = 4;

// Filter of a window. The value is taken from the sent PSDU at the offset, with flip applied.
struct Filter {
  bool enable = true;
  int offset = 0;
  uint32_t mask = 0xFFFFFFFFu;
  uint32_t flip = 0;
  uint32_t value = 0;
};

uint32_t filter_word(const Filter& f) {
  return (f.enable ? AL_RX_W_POLL_ENABLE : 0u) | ((static_cast<uint32_t>(f.offset) << AL_RX_W_POLL_OFFSET_SHIFT) & AL_RX_W_POLL_OFFSET_MASK);
}

std::vector<Beat> filter_beats(const Filter& f) {
  return {write_beat(AL_RX_W_POLL_OFFSET, filter_word(f)), write_beat(AL_RX_W_POLL_VALUE_OFFSET, f.value),
          write_beat(AL_RX_W_POLL_MASK_OFFSET, f.mask)};
}

void write_filter(Bench& b, const Filter& f) {
  std::vector<Beat> beats = filter_beats(f);
  b.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) b.fail("filter write 0x%03x got ERROR", beat.addr);
  }
}

// Four PSDU bytes from an offset, the first in bits 7:0, zero past the end
uint32_t bytes_at(const std::vector<uint8_t>& psdu, int offset) {
  uint32_t word = 0;
  for (int k = 0; k < 4; k++) {
    size_t index = static_cast<size_t>(offset + k);
    if (index < psdu.size()) word |= static_cast<uint32_t>(psdu[index]) << (8 * k);
  }
  return word;
}

// Match rule on what the channel sent
bool expect_match(const Filter& f, const std::vector<uint8_t>& psdu, int status) {
  int length = static_cast<int>(psdu.size());
  if (!f.enable || status != static_cast<int>(AL_RX_OK) || f.offset + 4 > length - 2) return false;
  return ((bytes_at(psdu, f.offset) ^ f.value) & f.mask) == 0;
}

Beacon poll_beacon(Bench& b, int chips, int burst, int psdu) {
  Beacon x;
  x.desc = beacon(chips, burst, 128, psdu, static_cast<int>(b.random() % 18), sfd_of(b), seed_of(b),
                  static_cast<int>(b.random() % 2));
  x.air.tau = 64.0 * fraction(b);
  x.air.carrier_phase = 6.283 * fraction(b);
  x.payload_seed = 1 + b.random() % 1000;
  x.open_to_first = -50 * kSym;
  return x;
}

// One window through the filter
struct Run {
  Beacon beacon;
  Filter filter;                       // the filter the start latches
  bool write = true;                   // write it before the start, else it is already there
  const Filter* rewrite = nullptr;     // written while the window searches
  std::shared_ptr<ChannelSource> composed;  // a composed frame in place of the channel frame
  std::function<void(Host&, Window&)> during;  // a hook of the case while the window runs
  bool set_value = true;               // take the value from the PSDU
  int corrections = 0;                 // RS corrections of a composed frame
};

struct Outcome {
  Window w;
  Record r;
  bool match = false;
  std::shared_ptr<ChannelSource> source;
};

Outcome run_poll(Host& h, Run run, const char* what) {
  Bench& b = h.bench();
  const Beacon& x = run.beacon;
  Placement p = place(b, x.open_to_first);
  std::shared_ptr<ChannelSource> source = source_at(b, x.desc, x.payload_seed, p, x.air);
  if (run.composed) source = run.composed;
  b.set_source(source);
  const std::vector<uint8_t>& psdu = source->truth().psdu;
  if (run.set_value) run.filter.value = bytes_at(psdu, run.filter.offset) ^ run.filter.flip;
  if (run.write) write_filter(b, run.filter);
  bool expect = expect_match(run.filter, psdu, x.status);
  b.note("%s: %s, filter %s at byte %d, value 0x%08x, mask 0x%08x, bytes 0x%08x, match expected %d", what,
         mode_name(x.desc), run.filter.enable ? "on" : "off", run.filter.offset, run.filter.value, run.filter.mask,
         bytes_at(psdu, run.filter.offset), expect);

  // Window, with the case's own work while it runs
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.antd = x.antd;
  Outcome out;
  out.source = source;
  out.w = h.start(c);
  if (!out.w.taken) return out;
  bool rewritten = false;
  h.set_hook([&](Window& now) {
    if (run.rewrite && !rewritten && now.phase_now == kPhaseSearch) {
      rewritten = true;
      for (const Beat& beat : filter_beats(*run.rewrite)) {
        h.inject(beat, [&b](const Beat& done) {
          if (done.error) b.fail("filter write 0x%03x during the window got ERROR", done.addr);
        });
      }
    }
    if (run.during) run.during(h, now);
  });
  uint64_t limit = end_limit(b, *source) + 20000;
  if (x.status == static_cast<int>(AL_RX_SFD_TIMEOUT))
    limit = out.w.c_search + static_cast<uint64_t>((kSfdLimitSymbols + 300) * kSym / kUnitsPerCycle);
  h.watch(out.w, limit);
  h.set_hook({});
  b.set_tx_en(false);
  if (run.rewrite && !rewritten) b.fail("%s: the window never reached SEARCH for the filter write", what);

  // Record and event
  Expect e;
  e.status = x.status;
  e.beacon = source;
  e.corrections = run.corrections;
  h.finish(out.w, e, &out.r);
  out.match = (out.r.words[0] & AL_RX_REC_POLL) != 0;
  if (out.match != expect) b.fail("%s: record POLL %d, expected %d", what, out.match, expect);
  std::vector<PollEvent> events = b.poll_watch().between(out.w.c_d, out.w.c_e + 1);
  if (events.size() == 1) {
    b.note("%s: %s record, POLL %d, event in cycle %" PRIu64 " (window end %" PRIu64 ") with time 0x%010" PRIx64
           ", CFO %d, %" PRIu64 " record reads checked against events so far",
           what, status_name(out.r.status), out.match, events[0].cycle, out.w.c_e, events[0].time,
           cfo_value(events[0].cfo), b.poll_watch().checked_reads());
    if (events[0].match != expect) b.fail("%s: o_poll_match %d, expected %d", what, events[0].match, expect);
  }
  return out;
}

// A composed frame of a beacon, its chips replaced
std::shared_ptr<ChannelSource> compose(Bench& b, const Beacon& x, const Composed& c) {
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, x.payload_seed, p, x.air);
  source->replace_chips(compose_chips(c), source->truth().t_first);
  return source;
}

Composed composed_of(const Beacon& x) {
  Composed c;
  c.desc = x.desc;
  c.phr_bits = al::phr_bits(x.desc);
  c.payload_chips = x.desc.sym_len == al::kSym512 ? 512 : 128;
  auto txbuf = payload_bytes(x.payload_seed, 1024);
  c.psdu = al::psdu_bytes(x.desc, txbuf.data(), static_cast<uint8_t>(x.payload_seed));
  return c;
}

// Cases: where the four bytes lie

void match_first_bytes(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 128, 0, 12);
  run_poll(h, run, "bytes 0 to 3");
}

void match_last_bytes(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 512, 1, 10);
  run.filter.offset = 4;
  run_poll(h, run, "the four bytes before the FCS");

  run.beacon = poll_beacon(b, 128, 0, 6);
  run.filter.offset = 0;
  run_poll(h, run, "the only four bytes of a 6-byte PSDU");
}

// A byte offset past the last four bytes before the FCS, at the PSDU's end and in a frame without payload
void offset_past_end(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 128, 1, 12);
  run.filter.offset = 7;
  run_poll(h, run, "bytes 7 to 10 of 12, the FCS's first among them");

  run.beacon = poll_beacon(b, 128, 1, 12);
  run.filter.offset = 1020;
  run.filter.mask = 0;
  run_poll(h, run, "byte 1020 under an empty mask");

  run.beacon = poll_beacon(b, 128, 0, 0);
  run.filter.offset = 0;
  run.filter.mask = 0;
  run_poll(h, run, "a frame without payload under an empty mask");

  run.beacon = poll_beacon(b, 128, 1, 5);
  run_poll(h, run, "a 5-byte PSDU under an empty mask");
}

// Cases: the value under the mask

void mask(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 128, 0, 16);
  run.filter.offset = 3;
  run.filter.mask = 0x00FFFF00u;
  run.filter.flip = 0x00010000u;
  run_poll(h, run, "one bit different under the mask");

  run.beacon = poll_beacon(b, 128, 1, 16);
  run.filter.flip = 0xFF0000FFu;
  run_poll(h, run, "bytes different outside the mask");

  run.beacon = poll_beacon(b, 128, 0, 16);
  run.filter.offset = 9;
  run.filter.mask = 0xFFFFFFFFu;
  run.filter.flip = 0x80000000u;
  run_poll(h, run, "the last byte's top bit different");
}

void disabled(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 128, 1, 12);
  run.filter.enable = false;
  run.filter.offset = 2;
  run_poll(h, run, "filter off, value and mask matching");

  run.beacon = poll_beacon(b, 128, 0, 12);
  run.filter.enable = true;
  run.filter.mask = 0;
  run.filter.flip = 0xFFFFFFFFu;
  run_poll(h, run, "filter on under an empty mask");
}

// A matching PSDU with a wrong FCS under good RS blocks
void bad_fcs(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 128, 1, 14);
  run.beacon.status = AL_RX_CRC_ERROR;
  Composed c = composed_of(run.beacon);
  c.psdu.back() ^= 0x5A;
  run.composed = compose(b, run.beacon, c);
  run.filter.offset = 1;
  run_poll(h, run, "matching bytes with a wrong FCS");
}

// The filter compares the bytes after RS correction
void after_correction(Bench& b) {
  Host h(b);
  h.init();
  Run run;
  run.beacon = poll_beacon(b, 128, 0, 12);
  Composed c = composed_of(run.beacon);
  c.corrupt_symbols = {0, 2, 4};
  run.composed = compose(b, run.beacon, c);
  run.corrections = 3;
  run_poll(h, run, "three symbol errors in the filter's bytes");
}

// A filter written while a window runs reaches only the next window
void written_in_window(Bench& b) {
  Host h(b);
  h.init();
  Beacon frame = poll_beacon(b, 128, 0, 12);
  auto txbuf = payload_bytes(frame.payload_seed, 1024);
  std::vector<uint8_t> psdu = al::psdu_bytes(frame.desc, txbuf.data(), static_cast<uint8_t>(frame.payload_seed));
  Filter on;
  on.offset = 5;
  on.value = bytes_at(psdu, on.offset);
  Filter off = on;
  off.enable = false;

  // Window 1 latched off, on written during it
  Run run;
  run.beacon = frame;
  run.filter = off;
  run.set_value = false;
  run.rewrite = &on;
  run_poll(h, run, "window 1, filter on written during it");

  // Window 2 takes on, off written during it
  run.filter = on;
  run.write = false;
  run.rewrite = &off;
  run.beacon.air.carrier_phase += 1.0;
  run_poll(h, run, "window 2, filter off written during it");

  // Window 3 takes off
  run.filter = off;
  run.rewrite = nullptr;
  run.beacon.air.tau = 64.0 * fraction(b);
  run_poll(h, run, "window 3");
}

// Cases: the event of every record status

void event_statuses(Bench& b) {
  Host h(b);
  h.init();

  // TIMEOUT in noise under an empty mask
  Filter any;
  any.mask = 0;
  write_filter(b, any);
  Air noise;
  noise.send_frame = false;
  noise.noise = true;
  noise.ebn0_db = 8.0;
  noise.seed = 5;
  b.set_source(source_at(b, beacon(128, 0, 128, 20, 0, 1, 1), 1, place(b, 0), noise));
  WindowConfig c;
  c.timeout = 4 * kSym;
  Window w = h.start(c);
  h.watch(w, w.c_t + 2000);
  Expect e;
  e.status = AL_RX_TIMEOUT;
  Record r;
  h.finish(w, e, &r);
  if (r.words[0] & AL_RX_REC_POLL) b.fail("TIMEOUT record with POLL set");

  // SFD_TIMEOUT: a preamble that stops without an SFD
  Run run;
  run.beacon = poll_beacon(b, 128, 1, 12);
  run.beacon.open_to_first = -40 * kSym;
  run.beacon.status = AL_RX_SFD_TIMEOUT;
  run.filter.mask = 0;
  Placement p = place(b, run.beacon.open_to_first);
  run.composed = source_at(b, run.beacon.desc, run.beacon.payload_seed, p, run.beacon.air);
  run.composed->cut_at_chip(static_cast<size_t>(508 * run.beacon.desc.preamble_len));
  run_poll(h, run, "preamble without an SFD");

  // PHR_ERROR: five of the PHR's twelve coded symbols wrong
  run = Run();
  run.beacon = poll_beacon(b, 128, 0, 12);
  run.beacon.status = AL_RX_PHR_ERROR;
  Composed phr = composed_of(run.beacon);
  phr.corrupt_phr = {0, 3, 5, 8, 11};
  run.composed = compose(b, run.beacon, phr);
  run_poll(h, run, "PHR with five symbol errors");

  // CRC_ERROR: six symbol errors in the only RS block
  run = Run();
  run.beacon = poll_beacon(b, 128, 1, 20);
  run.beacon.status = AL_RX_CRC_ERROR;
  Composed rs = composed_of(run.beacon);
  rs.corrupt_symbols = {2, 9, 14, 20, 27, 31};
  run.composed = compose(b, run.beacon, rs);
  run.filter.offset = 8;
  run_poll(h, run, "RS block with six symbol errors");
}

void event_blocked_aborted(Bench& b) {
  Host h(b);
  h.init();

  // BLOCKED: the transmitter enable in the payload of a matching frame
  Run run;
  run.beacon = poll_beacon(b, 128, 1, 24);
  run.beacon.status = AL_RX_BLOCKED;
  uint64_t rise = 0;
  run.during = [&rise](Host& host, Window& now) {
    if (rise == 0 && now.phase_now == kPhaseData) {
      rise = host.bench().cycle() + 1500;
      host.bench().schedule_tx_en(rise, true);
    }
  };
  Outcome blocked = run_poll(h, run, "transmitter enable in the payload");
  if (rise == 0) b.fail("DATA never seen");
  else if (blocked.w.c_e != rise) b.fail("window ended in cycle %" PRIu64 ", expected %" PRIu64, blocked.w.c_e, rise);

  // ABORTED: a stop once the decoders have the whole matching frame
  run.beacon = poll_beacon(b, 128, 0, 24);
  run.beacon.status = AL_RX_ABORTED;
  bool sent = false;
  run.during = [&sent](Host& host, Window& now) {
    if (!sent && now.phase_now == kPhaseDecode) {
      sent = true;
      host.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP));
    }
  };
  run_poll(h, run, "stop in DECODE");
  if (!sent) b.fail("DECODE never seen");
}

// A matching frame whose record finds the FIFO full still gives its event, with the match
void event_dropped(Bench& b) {
  Host h(b);
  h.init();
  Air noise;
  noise.send_frame = false;
  noise.noise = true;
  noise.seed = 9;
  b.set_source(source_at(b, beacon(128, 0, 128, 20, 0, 1, 1), 1, place(b, 0), noise));
  Expect e;
  e.status = AL_RX_TIMEOUT;
  e.pop = false;
  for (int k = 0; k < 4; k++) {
    WindowConfig c;
    c.timeout = 2 * kSym;
    Window w = h.start(c);
    h.watch(w, w.c_t + 2000);
    h.finish(w, e);
  }

  // Good matching frame, its record dropped
  Beacon x = poll_beacon(b, 128, 1, 12);
  x.antd = 3000;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, x.payload_seed, p, x.air);
  b.set_source(source);
  Filter f;
  f.offset = 2;
  f.value = bytes_at(source->truth().psdu, f.offset);
  write_filter(b, f);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.antd = x.antd;
  Window w = h.start(c);
  h.watch(w, end_limit(b, *source));
  Expect dropped;
  dropped.dropped = true;
  h.finish(w, dropped);

  // Event against the truth: the match, and the arrival less the antenna delay within one ADC sample
  std::vector<PollEvent> events = b.poll_watch().between(w.c_d, w.c_e + 1);
  if (events.size() == 1) {
    const PollEvent& event = events[0];
    double expect = source->to_bench_rx(source->truth().arrival_rx) - x.antd;
    int64_t whole = static_cast<int64_t>(std::floor(expect));
    double error = static_cast<double>(time_diff(event.time, wrap(whole))) - (expect - static_cast<double>(whole));
    b.note("dropped record: event in cycle %" PRIu64 ", match %d, time 0x%010" PRIx64 " (%.2f units from the arrival), "
           "CFO %d",
           event.cycle, event.match, event.time, error, cfo_value(event.cfo));
    if (!event.match) b.fail("event of the dropped record of a matching frame has o_poll_match 0");
    if (std::fabs(error) > 32.0) b.fail("event time %.2f units from the arrival less W_ANTD", error);
    if (event.stored) b.fail("bench: the record was expected to find the FIFO full");
  }

  // The four stored records, none of them the frame's
  for (int k = 0; k < 4; k++) {
    Record r = h.read_record();
    if (!r.valid || r.status != AL_RX_TIMEOUT || (r.words[0] & AL_RX_REC_POLL))
      b.fail("record %d: valid %d, %s, POLL %d; expected a TIMEOUT record without POLL", k, r.valid,
             status_name(r.status), (r.words[0] & AL_RX_REC_POLL) != 0);
    h.pop();
  }
}

// Reset in the middle of a matching frame: no event, the filter reads 0, and the registers
// written from the first cycle after reset reach the next window
void reset_in_window(Bench& b) {
  Host h(b);
  h.init();
  Beacon x = poll_beacon(b, 128, 0, 16);
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, x.payload_seed, p, x.air);
  b.set_source(source);
  Filter f;
  f.offset = 4;
  f.value = bytes_at(source->truth().psdu, f.offset);
  write_filter(b, f);
  Window w = h.start(window_at(x.desc, p, x.open_to_first));
  bool in_data = false;
  uint64_t data_seen = 0;
  h.watch(w, end_limit(b, *source), [&](const Window& now) {
    if (now.phase_now == kPhaseData && data_seen == 0) data_seen = b.cycle();
    in_data = data_seen != 0 && b.cycle() >= data_seen + 2000;
    return in_data || now.ended;
  });
  if (!in_data) {
    b.fail("the window left DATA before the planned reset");
    return;
  }

  // Reset with the W_POLL write held over its end, then a start in the first cycle after it, which
  // the reset configuration refuses, and the filter's registers read back
  uint64_t events_before = b.poll_watch().events().size();
  uint64_t reset_cycle = b.cycle();
  Filter next = f;
  next.offset = 6;
  next.value = bytes_at(source->truth().psdu, next.offset);
  std::vector<Beat> beats = {write_beat(AL_RX_W_POLL_OFFSET, filter_word(next)),
                             write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START),
                             read_beat(AL_RX_W_POLL_VALUE_OFFSET),
                             read_beat(AL_RX_W_POLL_MASK_OFFSET),
                             read_beat(AL_RX_W_POLL_OFFSET),
                             write_beat(AL_RX_W_POLL_VALUE_OFFSET, next.value),
                             write_beat(AL_RX_W_POLL_MASK_OFFSET, next.mask)};
  b.reset_with_transfers(kResetCycles, beats);
  h.reset_model();
  uint64_t first = reset_cycle + kResetCycles;
  b.note("reset in cycles %" PRIu64 " to %" PRIu64 ", %" PRIu64 " cycles into DATA", reset_cycle, first - 1,
         reset_cycle - data_seen);
  if (beats[1].addr_cycle != first)
    b.fail("start's address phase in cycle %" PRIu64 ", expected the first after reset, %" PRIu64,
           beats[1].addr_cycle, first);
  if (!beats[1].error) b.fail("start with the reset configuration taken, expected CONFIG_INVALID");
  const char* names[3] = {"W_POLL_VALUE", "W_POLL_MASK", "W_POLL"};
  uint32_t expect[3] = {0, 0, filter_word(next)};
  for (int k = 0; k < 3; k++) {
    const Beat& beat = beats[static_cast<size_t>(k + 2)];
    if (beat.error || beat.rdata != expect[k])
      b.fail("%s read in cycle %" PRIu64 " gave %s 0x%08x, expected OKAY 0x%08x", names[k], beat.data_cycle,
             beat.error ? "ERROR" : "OKAY", beat.rdata, expect[k]);
  }
  uint32_t error = h.read_error(true);
  if (error != AL_RX_ERROR_CONFIG_INVALID) b.fail("ERROR reads 0x%02x after the start", error);
  b.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE, false, "IRQ_ENABLE");

  // No event from the window that reset ended or from the refused start
  b.idle(2000);
  if (b.poll_watch().events().size() != events_before)
    b.fail("%zu poll events after the reset", b.poll_watch().events().size() - events_before);

  // The next window takes the filter written at the end of reset
  Run run;
  run.beacon = poll_beacon(b, 128, 1, 16);
  run.beacon.payload_seed = x.payload_seed;
  run.beacon.desc.psdu_len = x.desc.psdu_len;
  run.filter = next;
  run.write = false;
  run.set_value = false;
  run_poll(h, run, "first window after reset");
}

}  // namespace

void add_poll_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run) {
    list.push_back({name, std::move(run), "", 0});
  };
  add("poll_match_first_bytes", match_first_bytes);
  add("poll_match_last_bytes", match_last_bytes);
  add("poll_offset_past_end", offset_past_end);
  add("poll_mask", mask);
  add("poll_disabled", disabled);
  add("poll_bad_fcs", bad_fcs);
  add("poll_after_correction", after_correction);
  add("poll_written_in_window", written_in_window);
  add("poll_event_statuses", event_statuses);
  add("poll_event_blocked_aborted", event_blocked_aborted);
  add("poll_event_dropped", event_dropped);
  add("poll_reset_in_window", reset_in_window);
}

}  // namespace rxtb
