// Tag system test

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../common/case_run.h"
#include "Val_sys_tb.h"
#include "al_model.h"
#include "channel.h"
#include "rx_sources.h"
#include "sys_bench.h"
#include "sys_firmware.h"
#include "sys_poll.h"
#include "verilated.h"

namespace sys {

namespace {

constexpr int64_t kLeadTime = 1500 * kUnitsPerCycle;
constexpr int64_t kOpenToFirst = 4 * kSymbolUnits;
constexpr uint32_t kRxLead = 64;
constexpr uint32_t kRxTimeout = static_cast<uint32_t>(kOpenToFirst + 90 * kSymbolUnits);
constexpr uint64_t kRecordMargin = AL_RX_RECORD_LATENCY_MAX + 4000;
constexpr double kTimestampTolerance = 32.0;
constexpr uint16_t kAnchorId = 0xA001;
constexpr uint8_t kBeaconSeq = 0x21;
constexpr uint64_t kWatchdog = 700000;

// First-path fraction of 0.375, above the sidelobes of pulse shape 0 as the ADC samples it
constexpr uint32_t kCirBeacon = (0x60u << AL_RX_W_CIR_FP_SHIFT) | (AL_RX_W_CIR_RESET & AL_RX_W_CIR_SYMBOLS_MASK);

struct Scenario {
  al::Desc beacon;
  rxtb::Air air;
  uint16_t rx_antd = 0;
  Assignment assignment;
  al::Desc tag;
  std::vector<uint8_t> tag_payload;
  bool wrap = false;        // load the time so that it wraps this many units after the beacon's RMARKER
  int64_t wrap_after = 0;
  bool next_beacon = false; // open the next beacon's window before the slot frame and receive it
  int reset_cycles = 0;      // keep the beacon's record and reset in the middle of the slot frame
};

int64_t unwrap_near(const SysBench& b, uint64_t t) { return b.now() + time_diff(t, wrap(b.now())); }

uint64_t cycle_at_time(const SysBench& b, double time) {
  return b.cycle_of_sample(static_cast<int64_t>(std::ceil(time)) >> 4) + 1;
}

// Expected arrival of a beacon's RMARKER on the tag's time, less the RX antenna delay
double expected_timestamp(const rxtb::ChannelSource& s, uint16_t antd) {
  return s.to_bench_rx(s.truth().arrival_rx) - static_cast<double>(antd);
}

double timestamp_error(const rxtb::ChannelSource& s, uint64_t ts, uint16_t antd) {
  double expect = expected_timestamp(s, antd);
  double whole = std::floor(expect);
  return static_cast<double>(time_diff(ts, wrap(static_cast<int64_t>(whole)))) - (expect - whole);
}

const char* rx_status_name(int status) {
  static const char* names[] = {"OK", "TIMEOUT", "SFD_TIMEOUT", "PHR_ERROR", "CRC_ERROR", "BLOCKED", "ABORTED", "?"};
  return names[status & 7];
}

// Take a received beacon and check it against what the anchor sent
struct Reception {
  bool ok = false;
  RxRecord record;
  std::vector<uint8_t> psdu;
};

Reception collect(SysBench& b, Firmware& fw, const rxtb::ChannelSource& source, uint16_t antd, const char* what,
                  bool keep = false) {
  Reception r;
  uint64_t limit = cycle_at_time(b, source.to_bench_rx(source.truth().signal_end_rx)) + kRecordMargin;
  if (!fw.wait_irq(kRxIrq, limit)) {
    b.fail("%s: no receiver interrupt by cycle %" PRIu64, what, limit);
    return r;
  }
  r.record = fw.rx_record();
  if (!r.record.valid || r.record.status != static_cast<int>(AL_RX_OK)) {
    b.fail("%s: record %s with status %s", what, r.record.valid ? "valid" : "not valid",
           rx_status_name(r.record.status));
    return r;
  }
  r.psdu = fw.rx_psdu(r.record.buffer, r.record.length);
  if (!keep) fw.rx_done();

  // PSDU and timestamp against the truth
  const std::vector<uint8_t>& sent = source.truth().psdu;
  if (r.psdu != sent) {
    b.fail("%s: PSDU of %zu bytes differs from the %zu bytes sent", what, r.psdu.size(), sent.size());
    return r;
  }
  double error = timestamp_error(source, r.record.ts, antd);
  b.note("%s: OK in buffer %d, %d bytes, timestamp 0x%010" PRIx64
         " is %.2f units from the true arrival, first path %d, CFO %d",
         what, r.record.buffer, r.record.length, r.record.ts, error, r.record.first_path, r.record.cfo);
  if (std::fabs(error) > kTimestampTolerance) {
    b.fail("%s: timestamp %.2f units from the true arrival, more than one ADC sample", what, error);
    return r;
  }
  r.ok = true;
  return r;
}

// Check every lane sample of the run against the model's frame at t_r, with its RMARKER and enables
void check_frame(SysBench& b, const al::Desc& d, const std::vector<uint8_t>& payload, uint8_t seq, uint64_t t_r) {
  std::vector<uint8_t> txbuf = payload;
  txbuf.resize(AL_TXBUF_BYTES, 0);
  std::vector<int8_t> chips = al::frame_chips(d, txbuf.data(), seq);
  if (chips.empty()) {
    b.fail("model refused the tag's descriptor");
    return;
  }
  int64_t t_r_bench = unwrap_near(b, t_r);
  int64_t t_first = t_r_bench - static_cast<int64_t>(al::frame_span_units(d));
  int64_t first_sample = t_first >> 4;
  std::vector<int8_t> expect = al::shape_frame(chips, static_cast<int>(t_first & 15), d.shape, d.gain);
  int64_t end_sample = first_sample + static_cast<int64_t>(expect.size());

  // Samples inside the frame, then anything outside it
  const std::map<int64_t, int8_t>& seen = b.lane_samples();
  int wrong = 0;
  size_t nonzero = 0;
  for (size_t k = 0; k < expect.size(); k++) {
    int64_t sample = first_sample + static_cast<int64_t>(k);
    auto it = seen.find(sample);
    int got = it == seen.end() ? 0 : it->second;
    if (expect[k] != 0) nonzero++;
    if (got != expect[k] && wrong++ < 8)
      b.fail("slot frame sample %zu (absolute %" PRId64 ") is %d, model %d", k, sample, got, expect[k]);
  }
  for (const auto& entry : seen) {
    if ((entry.first < first_sample || entry.first >= end_sample) && wrong++ < 8)
      b.fail("lane sample %" PRId64 " is %d outside the slot frame [%" PRId64 ", %" PRId64 ")", entry.first,
             entry.second, first_sample, end_sample);
  }

  // RMARKER pulse
  const std::vector<int64_t>& rmarkers = b.rmarkers();
  if (rmarkers.size() != 1 || rmarkers[0] != (t_r_bench >> 4))
    b.fail("%zu RMARKER pulses, first at sample %" PRId64 ", expected one at %" PRId64, rmarkers.size(),
           rmarkers.empty() ? -1 : rmarkers[0], t_r_bench >> 4);

  // Enables from c0 - lead through c31 + lag
  uint64_t c0 = b.cycle_of_sample(first_sample);
  uint64_t c31 = b.cycle_of_sample(first_sample + 4 * static_cast<int64_t>(chips.size() - 1) + 31);
  const Pin pins[3] = {kTxEn, kPaEn, kLoEn};
  const char* names[3] = {"tx_en", "pa_en", "lo_en"};
  int max_lag = *std::max_element(d.lag.begin(), d.lag.end());
  b.run_until(c31 + static_cast<uint64_t>(max_lag) + 2);
  for (int e = 0; e < 3; e++) {
    const std::vector<Edge>& edges = b.edges(pins[e]);
    uint64_t rise = c0 - d.lead[static_cast<size_t>(e)];
    uint64_t fall = c31 + d.lag[static_cast<size_t>(e)] + 1;
    bool right = edges.size() == 2 && edges[0].level && edges[0].cycle == rise && !edges[1].level &&
                 edges[1].cycle == fall;
    if (!right)
      b.fail("%s: %zu edges, first at cycle %" PRIu64 ", expected a rise at %" PRIu64 " and a fall at %" PRIu64,
             names[e], edges.size(), edges.empty() ? 0 : edges[0].cycle, rise, fall);
  }
  b.note("slot frame: %zu samples (%zu nonzero) against the model at T_r 0x%010" PRIx64 ", phase %d, %d wrong",
         expect.size(), nonzero, t_r, static_cast<int>(t_first & 15), wrong);
}

// Check that the window opened before the blink stays pending through it and rises on time
void check_pending(SysBench& b, const std::vector<std::pair<uint64_t, uint32_t>>& polls, uint64_t c_d,
                   const RxWindow& w) {
  uint64_t c_min = c_d + AL_RX_START_LATENCY;
  int64_t need = time_diff(w.t_open, wrap(b.time_of(c_min) + kUnitsPerCycle * w.lead));
  uint64_t c_r = c_min + (need > 0 ? static_cast<uint64_t>((need + kUnitsPerCycle - 1) / kUnitsPerCycle) : 0);

  const std::vector<Edge>& tx = b.edges(kTxEn);
  if (tx.size() < 2 || tx[0].cycle <= c_d || tx[1].cycle + 1 >= c_r) {
    b.fail("the blink does not lie inside the pending window (start %" PRIu64 ", rise %" PRIu64 ")", c_d, c_r);
    return;
  }
  uint64_t rx_rise = 0;
  for (const Edge& e : b.edges(kRxEn)) {
    if (e.cycle > c_d && e.level) {
      rx_rise = e.cycle;
      break;
    }
  }
  if (rx_rise != c_r) b.fail("o_rx_en rose in cycle %" PRIu64 ", expected %" PRIu64, rx_rise, c_r);

  int during = 0;
  int before = 0;
  for (const auto& poll : polls) {
    if (poll.first <= c_d || poll.first >= c_r) continue;
    uint32_t phase = poll.second & AL_RX_STATUS_PHASE_MASK;
    if (phase != AL_RX_PHASE_PENDING)
      b.fail("STATUS.PHASE reads %u in cycle %" PRIu64 ", before the window's rise", phase, poll.first);
    before++;
    if (poll.first >= tx[0].cycle && poll.first < tx[1].cycle) during++;
  }
  if (during == 0) b.fail("no STATUS read while tx_en was high");
  b.note("next window: pending from cycle %" PRIu64 ", tx_en high %" PRIu64 " to %" PRIu64 ", o_rx_en rose in %" PRIu64
         ", %d STATUS reads pending (%d of them during the blink)",
         c_d + 1, tx[0].cycle, tx[1].cycle - 1, rx_rise, before, during);
}

// Register access presented around a reset, with the value it writes or the one a read must return
struct ResetAccess {
  const char* name;
  uint32_t addr;
  bool write;
  uint32_t value;
};

// Reset with the first access in the last reset cycle and the rest from the first cycle after it
void reset_with(SysBench& b, int cycles, const std::vector<ResetAccess>& accesses, const char* what) {
  std::vector<Beat> beats;
  for (const ResetAccess& access : accesses) {
    Beat beat;
    beat.addr = access.addr;
    beat.write = access.write;
    beat.wdata = access.write ? access.value : 0;
    beats.push_back(beat);
  }
  uint64_t c_reset = b.cycle();
  uint64_t reset_checked = b.reset_cycles();
  b.reset_with_transfers(cycles, beats);
  uint64_t c_first = c_reset + static_cast<uint64_t>(cycles);
  if (b.reset_end() != c_first || b.reset_cycles() - reset_checked != static_cast<uint64_t>(cycles))
    b.fail("%s: reset ended before cycle %" PRIu64 ", expected before %" PRIu64, what, b.reset_end(), c_first);

  // Held access performed on the reset state, the next one taken normally
  if (beats[0].addr_cycle != c_first - 1 || beats[0].data_cycle != c_first)
    b.fail("%s: %s address phase in cycle %" PRIu64 " and data phase ending in %" PRIu64 ", expected %" PRIu64
           " and %" PRIu64,
           what, accesses[0].name, beats[0].addr_cycle, beats[0].data_cycle, c_first - 1, c_first);
  if (beats[1].addr_cycle != c_first)
    b.fail("%s: %s address phase in cycle %" PRIu64 ", expected %" PRIu64, what, accesses[1].name,
           beats[1].addr_cycle, c_first);
  int wrong = 0;
  for (size_t k = 0; k < beats.size(); k++) {
    uint32_t expect = accesses[k].write ? 0 : accesses[k].value;
    if (accesses[k].addr == kTxBase + AL_SYSTIME_LO_OFFSET)
      expect = static_cast<uint32_t>(b.time_of(beats[k].data_cycle));
    if (beats[k].error || (!accesses[k].write && beats[k].rdata != expect)) {
      b.fail("%s: %s %s in cycle %" PRIu64 " gave %s 0x%08x, expected OKAY 0x%08x", what, accesses[k].name,
             accesses[k].write ? "write" : "read", beats[k].data_cycle, beats[k].error ? "ERROR" : "OKAY",
             beats[k].rdata, expect);
      wrong++;
    }
  }

  // Check that no output moved after reset
  const char* names[kPins] = {"tx_en", "pa_en", "lo_en", "o_rx_en", "tx irq", "rx irq"};
  for (int p = 0; p < kPins; p++) {
    if (!b.edges(static_cast<Pin>(p)).empty())
      b.fail("%s: %s rose in cycle %" PRIu64 " after reset", what, names[p], b.edges(static_cast<Pin>(p))[0].cycle);
  }
  if (!b.lane_samples().empty() || !b.rmarkers().empty())
    b.fail("%s: %zu lane samples and %zu RMARKER pulses after reset, the first at sample %" PRId64, what,
           b.lane_samples().size(), b.rmarkers().size(),
           b.lane_samples().empty() ? -1 : b.lane_samples().begin()->first);
  b.note("%s: %d reset cycles, %zu accesses, the first held from cycle %" PRIu64 " to %" PRIu64
         ", %d wrong, quiet for %" PRIu64 " cycles after reset",
         what, cycles, beats.size(), beats[0].addr_cycle, beats[0].data_cycle, wrong, b.cycle() - c_first);
}

// Reset in the middle of the slot frame while the next window is pending, then once more while idle
void reset_in_frame(SysBench& b, Firmware& fw, const Scenario& s, uint64_t t_r) {
  int64_t t_r_bench = unwrap_near(b, t_r);
  int64_t t_first = t_r_bench - static_cast<int64_t>(al::frame_span_units(s.tag));
  uint64_t c_reset = b.cycle_of_sample(((t_first + t_r_bench) / 2) >> 4);
  if (c_reset < b.cycle() + 64) {
    b.fail("the middle of the slot frame (cycle %" PRIu64 ") is already near", c_reset);
    return;
  }

  // Check that both blocks are busy just before reset
  b.run_until(c_reset - 8);
  std::vector<Beat> state(2);
  state[0].addr = kTxBase + AL_STATUS_OFFSET;
  state[1].addr = kRxBase + AL_RX_STATUS_OFFSET;
  b.transfer(state);
  b.run_until(c_reset);
  uint32_t tx_status = state[0].rdata;
  uint32_t rx_status = state[1].rdata;
  uint32_t tx_busy = AL_STATUS_BUSY | AL_STATUS_TX_EN | AL_STATUS_SLOT_ON;
  if ((tx_status & tx_busy) != tx_busy || !b.pin(kTxEn) || b.lane_samples().empty())
    b.fail("the transmitter is not sending its slot frame before reset (STATUS 0x%08x)", tx_status);
  if ((rx_status & AL_RX_STATUS_PHASE_MASK) != AL_RX_PHASE_PENDING || !b.pin(kRxIrq))
    b.fail("the receiver has no pending window and held record before reset (STATUS 0x%08x)", rx_status);
  b.note("reset in cycle %" PRIu64 " after %zu lane samples of the slot frame, TX STATUS 0x%08x, RX STATUS 0x%08x",
         c_reset, b.lane_samples().size(), tx_status, rx_status);

  // Reset state of both blocks, the receiver's W_CIR held across the end of reset
  const std::vector<ResetAccess> in_frame = {
      {"RX W_CIR", kRxBase + AL_RX_W_CIR_OFFSET, false, AL_RX_W_CIR_RESET},
      {"TX STATUS", kTxBase + AL_STATUS_OFFSET, false, 0},
      {"TX SLOT_CTRL", kTxBase + AL_SLOT_CTRL_OFFSET, false, 0},
      {"TX SLOT_START_LO", kTxBase + AL_SLOT_START_LO_OFFSET, false, 0},
      {"TX SLOT_PERIOD", kTxBase + AL_SLOT_PERIOD_OFFSET, false, 0},
      {"TX QUEUE_STATUS", kTxBase + AL_QUEUE_STATUS_OFFSET, false, 0},
      {"TX REC_STATUS", kTxBase + AL_REC_STATUS_OFFSET, false, 0},
      {"TX IRQ_STATUS", kTxBase + AL_IRQ_STATUS_OFFSET, false, 0},
      {"TX IRQ_ENABLE", kTxBase + AL_IRQ_ENABLE_OFFSET, false, 0},
      {"TX ERROR", kTxBase + AL_ERROR_OFFSET, false, 0},
      {"TX D_TIMING", kTxBase + AL_D_TIMING_OFFSET, false, 0},
      {"TX SYSTIME_LO", kTxBase + AL_SYSTIME_LO_OFFSET, false, 0},
      {"RX STATUS", kRxBase + AL_RX_STATUS_OFFSET, false, 0},
      {"RX REC_STATUS", kRxBase + AL_RX_REC_STATUS_OFFSET, false, 0},
      {"RX REC_COUNT", kRxBase + AL_RX_REC_COUNT_OFFSET, false, 0},
      {"RX IRQ_STATUS", kRxBase + AL_RX_IRQ_STATUS_OFFSET, false, 0},
      {"RX IRQ_ENABLE", kRxBase + AL_RX_IRQ_ENABLE_OFFSET, false, 0},
      {"RX ERROR", kRxBase + AL_RX_ERROR_OFFSET, false, 0},
      {"RX W_OPEN_LO", kRxBase + AL_RX_W_OPEN_LO_OFFSET, false, 0},
      {"RX W_LEAD", kRxBase + AL_RX_W_LEAD_OFFSET, false, 0},
      {"RX W_ACQ", kRxBase + AL_RX_W_ACQ_OFFSET, false, AL_RX_W_ACQ_RESET},
  };
  reset_with(b, s.reset_cycles, in_frame, "reset in the slot frame");

  // Second reset with a transmitter write held across its end, which must survive
  constexpr uint32_t kHeldSeed = 0x1357;
  const std::vector<ResetAccess> idle = {
      {"TX D_SCRAMBLER", kTxBase + AL_D_SCRAMBLER_OFFSET, true, kHeldSeed},
      {"RX ID", kRxBase + AL_RX_ID_OFFSET, false, AL_RX_ID_VALUE},
      {"TX D_SCRAMBLER", kTxBase + AL_D_SCRAMBLER_OFFSET, false, kHeldSeed},
      {"TX VERSION", kTxBase + AL_VERSION_OFFSET, false, AL_VERSION_VALUE},
      {"RX W_CIR", kRxBase + AL_RX_W_CIR_OFFSET, false, AL_RX_W_CIR_RESET},
      {"TX SYSTIME_LO", kTxBase + AL_SYSTIME_LO_OFFSET, false, 0},
  };
  b.idle(16);
  reset_with(b, 3, idle, "reset while idle");

  uint64_t read_cycle = 0;
  uint64_t systime = fw.systime(&read_cycle);
  if (systime != wrap(b.time_of(read_cycle)))
    b.fail("SYSTIME reads 0x%010" PRIx64 ", the bench counts 0x%010" PRIx64, systime, wrap(b.time_of(read_cycle)));
}

void run(SysBench& b, const Scenario& s) {
  Firmware fw(b);
  if (!fw.init()) return;
  auto timeline = std::make_shared<Timeline>();
  b.set_source(timeline);

  al::Desc beacon = s.beacon;
  std::vector<uint8_t> beacon_payload = encode_assignment(s.assignment);
  beacon.psdu_len = static_cast<int>(kHeaderBytes + beacon_payload.size() + kFcsBytes);
  beacon.auto_hdr = true;
  beacon.tag_id = kAnchorId;
  int64_t beacon_span = static_cast<int64_t>(al::frame_span_units(beacon));

  // Place the time so that it wraps at a chosen distance after the beacon
  if (s.wrap) {
    int64_t ahead = kLeadTime + kOpenToFirst + beacon_span + 64 * kUnitsPerCycle;
    int64_t value = kWrap - s.wrap_after - ahead;
    value -= value % kWordUnits;
    uint64_t data_cycle = 0;
    if (!fw.load_systime(static_cast<uint64_t>(value), &data_cycle)) return;
    b.follow_time_load(data_cycle, static_cast<uint64_t>(value));
    b.note("system time loaded with 0x%010" PRIx64, static_cast<uint64_t>(value));
  }
  uint64_t read_cycle = 0;
  uint64_t systime = fw.systime(&read_cycle);
  if (systime != wrap(b.time_of(read_cycle)))
    b.fail("SYSTIME reads 0x%010" PRIx64 ", the bench counts 0x%010" PRIx64, systime, wrap(b.time_of(read_cycle)));

  // Anchor's beacon and the window that waits for it
  int64_t t_open = b.now() + kLeadTime;
  double whole_tau = std::floor(s.air.tau);
  rxtb::Air air = s.air;
  air.tau -= whole_tau;
  int64_t t_first = t_open + kOpenToFirst - static_cast<int64_t>(whole_tau);
  auto first = rxtb::make_beacon(beacon, beacon_payload, kBeaconSeq, t_first,
                                 b.word_grid(t_open - 2 * kSymbolUnits), air);
  timeline->add(INT64_MIN, first);
  RxWindow window = window_for(beacon);
  window.antd = s.rx_antd;
  window.cir = kCirBeacon;
  window.lead = kRxLead;
  window.timeout = kRxTimeout;
  window.t_open = wrap(t_open);
  b.note("beacon: L=%d, %s, R=%d, code %d, P=%d, arrival %.2f, carrier %.1f ppm, clock %.1f ppm",
         beacon.sym_len == al::kSym512 ? 512 : 128, beacon.burst_mode ? "124.8 MHz" : "62.4 MHz",
         beacon.preamble_len, beacon.code_index, beacon.psdu_len, first->to_bench_rx(first->truth().arrival_rx),
         air.carrier_ppm, air.clock_ppm);
  uint64_t c_d = 0;
  if (!fw.rx_open(window, true, &c_d)) return;
  Reception one = collect(b, fw, *first, s.rx_antd, "beacon", s.reset_cycles > 0);
  if (!one.ok) return;

  // Firmware: slot timer from the timestamp and the assignment, then the slot frame
  Assignment a;
  if (!decode_assignment(one.psdu, a) || a.tag != s.tag.tag_id) {
    b.fail("firmware: no slot assignment for tag 0x%04x in the beacon", s.tag.tag_id);
    return;
  }
  uint64_t slot_start = wrap(static_cast<int64_t>(one.record.ts) + a.slot_offset);
  int64_t ahead = time_diff(slot_start, fw.systime());
  int max_lead = *std::max_element(s.tag.lead.begin(), s.tag.lead.end());
  int64_t need = static_cast<int64_t>(al::frame_span_units(s.tag)) + (al::kLeadFixed + max_lead + 256) * kUnitsPerCycle;
  if (ahead < need) {
    b.fail("firmware: slot 0 at 0x%010" PRIx64 " is only %" PRId64 " units ahead, %" PRId64 " needed", slot_start,
           ahead, need);
    return;
  }
  if (!fw.tx_slot_on(slot_start, a.slot_period, 0)) return;
  if (!fw.tx_buffer(s.tag.buffer, s.tag_payload)) return;
  if (!fw.tx_push(s.tag)) return;
  b.note("firmware: slot 0 at 0x%010" PRIx64 " (%" PRId64 " units ahead), period %u, slot frame pushed", slot_start,
         ahead, a.slot_period);

  // Expected T_r from the reported timestamp, and how far the truth puts it
  uint64_t t_r = wrap(static_cast<int64_t>(one.record.ts) + s.assignment.slot_offset + s.tag.slot_offset + s.tag.antd);
  double true_t_r = expected_timestamp(*first, s.rx_antd) + s.assignment.slot_offset + s.tag.slot_offset + s.tag.antd;
  double drift = static_cast<double>(unwrap_near(b, t_r)) - true_t_r;
  b.note("slot frame due at T_r 0x%010" PRIx64 ", %.2f units from the one the true arrival gives", t_r, drift);
  if (std::fabs(drift) > kTimestampTolerance) b.fail("expected T_r %.2f units from the true arrival's", drift);
  if (s.wrap) {
    int64_t ts_bench = unwrap_near(b, one.record.ts);
    if (!(ts_bench < kWrap && unwrap_near(b, t_r) >= kWrap && b.now() < kWrap))
      b.fail("the time wrap does not fall between the beacon and the slot frame");
  }

  // Next beacon's window, opened before the blink
  std::shared_ptr<rxtb::ChannelSource> second;
  RxWindow next = window;
  uint64_t c_d_next = 0;
  if (s.next_beacon) {
    int64_t beacon_first = static_cast<int64_t>(s.rx_antd) + a.beacon_interval - beacon_span - kOpenToFirst;
    next.t_open = wrap(static_cast<int64_t>(one.record.ts) + beacon_first);
    int64_t t_open_next = unwrap_near(b, next.t_open);
    rxtb::Air air_next = air;
    air_next.carrier_phase += 1.3;
    air_next.seed += 1;
    second = rxtb::make_beacon(beacon, beacon_payload, static_cast<uint8_t>(kBeaconSeq + 1),
                               t_first + s.assignment.beacon_interval,
                               b.word_grid(t_open_next - 2 * kSymbolUnits), air_next);
    timeline->add(t_open_next - 4 * kSymbolUnits, second);
    if (!fw.rx_open(next, true, &c_d_next)) return;
    b.note("firmware: next window opens at 0x%010" PRIx64, next.t_open);
  }

  if (s.reset_cycles > 0) {
    reset_in_frame(b, fw, s, t_r);
    return;
  }

  // Firmware sleeps until the slot frame's record, reading the receiver's STATUS as it waits
  std::vector<std::pair<uint64_t, uint32_t>> polls;
  std::function<void()> poll;
  if (s.next_beacon) {
    poll = [&]() {
      uint64_t cycle = 0;
      uint32_t status = fw.rx_status(&cycle);
      polls.push_back({cycle, status});
    };
  }
  uint64_t limit =
      b.cycle() + (al::airtime_units(s.tag) + static_cast<uint64_t>(ahead)) / kUnitsPerCycle + kRecordMargin;
  if (!fw.wait_irq(kTxIrq, limit, poll, 48)) {
    b.fail("no transmitter interrupt by cycle %" PRIu64, limit);
    return;
  }
  TxRecord rec = fw.tx_record();
  fw.tx_done();
  if (!rec.valid || rec.status != static_cast<int>(AL_REC_SENT) || rec.seq != 0 || rec.buffer != s.tag.buffer ||
      rec.ts != t_r)
    b.fail("slot frame record: valid %d, status %d, sequence %d, buffer %d, timestamp 0x%010" PRIx64
           ", expected SENT, 0, %d, 0x%010" PRIx64,
           rec.valid, rec.status, rec.seq, rec.buffer, rec.ts, s.tag.buffer, t_r);
  check_frame(b, s.tag, s.tag_payload, 0, t_r);

  // Next beacon, received after the blink
  if (s.next_beacon) {
    Reception two = collect(b, fw, *second, s.rx_antd, "next beacon");
    check_pending(b, polls, c_d_next, next);
    if (two.ok) {
      int64_t gap = time_diff(two.record.ts, one.record.ts);
      b.note("beacon interval measured as %" PRId64 " units, sent as %u", gap, s.assignment.beacon_interval);
    }
  }
}

al::Desc beacon_desc(int burst, int code, uint8_t sfd, uint16_t seed, int shape) {
  al::Desc d;
  d.timing = al::kAtTime;
  d.sym_len = al::kSym128;
  d.burst_mode = burst;
  d.preamble_len = 128;
  d.code_index = code;
  d.sfd = sfd;
  d.scr_seed = seed;
  d.shape = shape;
  return d;
}

al::Desc tag_desc(int sym_len, int burst, int preamble, int code, uint8_t sfd, uint16_t seed, int shape, int gain) {
  al::Desc d;
  d.timing = al::kAtSlot;
  d.buffer = 0;
  d.psdu_len = 9;
  d.auto_hdr = true;
  d.tag_id = 0x0042;
  d.sym_len = sym_len;
  d.burst_mode = burst;
  d.preamble_len = preamble;
  d.code_index = code;
  d.sfd = sfd;
  d.scr_seed = seed;
  d.shape = shape;
  d.gain = gain;
  return d;
}

// Beacon at 124.8 MHz, slot frame at 32 chips a symbol, next beacon's window pending across the blink
Scenario slot_scenario() {
  Scenario s;
  s.beacon = beacon_desc(al::kPrf124, 5, 0x3C, 0x1234, 0);
  s.air.tau = 1234.56;
  s.air.carrier_phase = 2.1;
  s.rx_antd = 10768;
  s.tag = tag_desc(al::kSym32, al::kPrf124, 32, 3, 0x5A, 0x2B1D, 1, 40);
  s.tag.antd = 16436;
  s.tag.lead = {200, 100, 400};
  s.tag.lag = {20, 10, 30};
  s.tag_payload = {0x10, 0x20, 0x30, 0x40};
  s.assignment = {0x0042, 6401237, 12500000, 12500000};
  s.next_beacon = true;
  return s;
}

void slot_from_beacon(SysBench& b) { run(b, slot_scenario()); }

// Reset in the middle of the slot frame with the next window pending, then the whole flow again
void reset_in_slot_frame(SysBench& b) {
  Scenario s = slot_scenario();
  s.reset_cycles = 6;
  run(b, s);

  s.reset_cycles = 0;
  b.note("slot flow again from time 0");
  run(b, s);
}

// Beacon at 62.4 MHz with carrier and clock offsets, and a time wrap between the beacon and the slot
void slot_across_wrap(SysBench& b) {
  Scenario s;
  s.beacon = beacon_desc(al::kPrf62, 11, 0xA7, 0x4D21, 1);
  s.air.tau = 503.3;
  s.air.carrier_ppm = 20.0;
  s.air.clock_ppm = -15.0;
  s.air.carrier_phase = 0.7;
  s.tag = tag_desc(al::kSym128, al::kPrf62, 16, 9, 0xC3, 0x7001, 0, 63);
  s.tag.antd = 0x2040;
  s.tag.slot_offset = 0x3000;
  s.tag.lead = {300, 150, 350};
  s.tag.lag = {40, 5, 60};
  s.tag_payload = {0xDE, 0xAD, 0xBE, 0xEF};
  s.assignment = {0x0042, 5901111, 1000000, 20000000};
  s.wrap = true;
  s.wrap_after = 4900000;
  run(b, s);
}

struct Test {
  std::string name;
  std::function<void(SysBench&)> run;
};

std::vector<Test> all_tests() {
  std::vector<Test> list = {{"slot_from_beacon", slot_from_beacon},
                            {"slot_across_wrap", slot_across_wrap},
                            {"reset_in_slot_frame", reset_in_slot_frame}};
  for (const PollCase& c : poll_cases()) list.push_back({c.name, c.run});
  return list;
}

}  // namespace

}  // namespace sys

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string coef_path;
  std::vector<std::string> wanted;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--coef" && i + 1 < argc) {
      coef_path = argv[++i];
    } else if (arg == "--test" && i + 1 < argc) {
      wanted.push_back(argv[++i]);
    } else if (arg == "--list") {
      list = true;
    } else if (arg[0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  std::vector<sys::Test> tests = sys::all_tests();
  if (list) {
    for (const auto& t : tests) std::printf("%s\n", t.name.c_str());
    return 0;
  }
  if (coef_path.empty() || !al::load_coef_table(coef_path.c_str())) {
    std::printf("cannot load the coefficient table '%s'\n0 passed, 1 failed\n", coef_path.c_str());
    return 1;
  }

  // Directed cases, each on a fresh instance
  return runner::run_directed(
      tests, wanted, [](const sys::Test&) { return ""; },
      [&](const sys::Test& t, uint64_t& cycles) {
        sys::SysBench bench(context.get(), runner::name_seed(t.name), t.name);
        bench.set_watchdog(sys::kWatchdog);
        t.run(bench);
        cycles = bench.cycle();
        return !bench.failed();
      });
}
